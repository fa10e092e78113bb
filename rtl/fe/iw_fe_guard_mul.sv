module iw_fe_guard_mul #(
    parameter int unsigned DataW = 20,
    parameter int unsigned OutW = 30,
    parameter longint unsigned Coef = 64'd1,
    // product bits below this position are dropped, term by term
    parameter int unsigned DropW = 22
) (
    input  logic signed [DataW-1:0] base_i,
    // adds one to base_i, only with a negative base_i
    input  logic                    carry_i,
    input  logic signed [ OutW-1:0] addend_i,
    output logic signed [ OutW-1:0] sum_o
);

  `include "iw_assert.svh"

  localparam int unsigned CoefW = 64;

  // canonic signed-digit form of Coef, one entry per bit position
  typedef int digits_t[CoefW];

  function automatic digits_t csd_digits(longint unsigned value);
    digits_t digits;
    longint unsigned rest;
    rest = value;
    for (int position = 0; position < CoefW; position++) begin
      digits[position] = 0;
      if (rest[0]) begin
        if (rest[1]) begin
          digits[position] = -1;
          rest = rest + 64'd1;
        end else begin
          digits[position] = 1;
          rest = rest - 64'd1;
        end
      end
      rest = rest >> 1;
    end
    return digits;
  endfunction

  localparam digits_t Digits = csd_digits(Coef);

  // what the increment adds through the terms that are kept whole
  function automatic longint carry_weight();
    longint weight;
    weight = 0;
    for (int position = DropW; position < CoefW; position++) begin
      if (Digits[position] > 0) begin
        weight = weight + (64'sd1 <<< (position - DropW));
      end else if (Digits[position] < 0) begin
        weight = weight - (64'sd1 <<< (position - DropW));
      end
    end
    return weight;
  endfunction

  localparam logic signed [OutW-1:0] CarryTerm = OutW'(carry_weight());

  function automatic logic [DataW-1:0] low_mask(int shift);
    logic [DataW-1:0] mask;
    for (int bit_index = 0; bit_index < DataW; bit_index++) begin
      mask[bit_index] = bit_index < shift;
    end
    return mask;
  endfunction

  logic signed [OutW-1:0] extended;

  assign extended = OutW'(base_i);

  // Each term is floor(digit x (base + carry) x 2^(position - DropW)). A dropped term is taken
  // from the base alone and corrected by one bit, so the increment never passes an adder
  // before the tree. All terms and the addend form one multi-operand add.
  always_comb begin
    logic signed [OutW-1:0] shifted;
    logic signed [OutW-1:0] correction;
    sum_o = addend_i + (carry_i ? CarryTerm : '0);
    for (int position = 0; position < CoefW; position++) begin
      shifted = extended >>> (position < DropW ? DropW - position : 0);
      correction = '0;
      if (position >= DropW) begin
        if (Digits[position] > 0) begin
          sum_o = sum_o + (extended <<< (position - DropW));
        end else if (Digits[position] < 0) begin
          sum_o = sum_o - (extended <<< (position - DropW));
        end
      end else if (Digits[position] > 0) begin
        correction[0] = carry_i &&
            (base_i & low_mask(DropW - position)) == low_mask(DropW - position);
        sum_o = sum_o + shifted + correction;
      end else if (Digits[position] < 0) begin
        correction[0] = !carry_i && (base_i & low_mask(DropW - position)) == '0;
        sum_o = sum_o + ~shifted + correction;
      end
    end
  end

endmodule
