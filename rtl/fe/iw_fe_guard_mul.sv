module iw_fe_guard_mul #(
    parameter int unsigned DataW = 20,
    parameter int unsigned OutW = 30,
    parameter longint unsigned Coef = 64'd1,
    // product bits below this position are dropped, term by term
    parameter int unsigned DropW = 22,
    // fraction bits of the sum below the section word, removed by the quantizer that follows
    parameter int unsigned GuardW = 6
) (
    input  logic signed [DataW-1:0] base_i,
    // adds one to base_i, only with a negative base_i
    input  logic                    carry_i,
    // correction bits of the dropped terms, from fix_o of the previous step
    input  logic        [DropW-1:0] fix_i,
    input  logic signed [ OutW-1:0] addend_i,
    output logic signed [ OutW-1:0] sum_o,
    // correction bits for the base and increment that the quantizer makes of sum_o
    output logic        [DropW-1:0] fix_o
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

  localparam int unsigned HighW = OutW - GuardW;
  localparam logic signed [HighW-1:0] MaxValue = HighW'((64'sd1 <<< (DataW - 1)) - 1);
  localparam logic signed [HighW-1:0] MinValue = -HighW'(64'sd1 <<< (DataW - 1));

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
        correction[0] = fix_i[position];
        sum_o = sum_o + shifted + correction;
      end else if (Digits[position] < 0) begin
        correction[0] = !fix_i[position];
        sum_o = sum_o + ~shifted + correction;
      end
    end
  end

  // next correction bits
  // They are formed from the quotient ahead of the quantizer's saturation, in parallel with
  // it, so that the reductions over the low bits of the base are not at the start of the loop.
  // A positive digit adds one when the increment is set and the low bits of the base are all
  // ones. A negative digit adds one when the increment is clear and the low bits are zero,
  // held inverted so that the zero state is all zeros.
  logic signed [HighW-1:0] floor_value;
  logic                    round_up;
  logic                    above;
  logic                    below;
  logic        [DataW-1:0] low_bits;

  assign floor_value = sum_o[OutW-1:GuardW];
  assign round_up    = sum_o[OutW-1] && sum_o[GuardW-1:0] != '0;
  assign above       = floor_value > MaxValue;
  assign below       = floor_value < MinValue;
  assign low_bits    = floor_value[DataW-1:0];

  always_comb begin
    fix_o = '0;
    for (int position = 0; position < DropW; position++) begin
      if (Digits[position] > 0) begin
        fix_o[position] = !above && !below && round_up &&
            (low_bits & low_mask(DropW - position)) == low_mask(DropW - position);
      end else if (Digits[position] < 0) begin
        if (above) begin
          fix_o[position] = 1'b1;
        end else if (below) begin
          fix_o[position] = DropW - position >= DataW;
        end else begin
          fix_o[position] = round_up || (low_bits & low_mask(DropW - position)) != '0;
        end
      end
    end
  end

endmodule
