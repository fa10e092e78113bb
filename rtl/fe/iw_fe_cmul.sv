module iw_fe_cmul #(
    parameter int unsigned InW = 20,
    parameter int unsigned OutW = 36,
    parameter longint unsigned Coef = 64'd1,
    // second coefficient taken while alternate_i is set, zero for none
    parameter longint unsigned AltCoef = 64'd0,
    // subtract the product from the addend instead of adding it
    parameter bit Negate = 1'b0,
    // constant added to the sum, only without AltCoef
    parameter longint Offset = 0
) (
    input  logic signed [ InW-1:0] data_i,
    // adds one to data_i, only without AltCoef
    input  logic                   carry_i,
    input  logic                   alternate_i,
    input  logic signed [OutW-1:0] addend_i,
    output logic signed [OutW-1:0] sum_o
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
      if (Negate) begin
        digits[position] = -digits[position];
      end
      rest = rest >> 1;
    end
    return digits;
  endfunction

  localparam digits_t Digits = csd_digits(Coef);
  localparam digits_t AltDigits = csd_digits(AltCoef);
  localparam logic signed [OutW-1:0] CarryTerm = Negate ? -OutW'(Coef) : OutW'(Coef);
  localparam logic signed [OutW-1:0] OffsetTerm = OutW'(Offset);

  logic signed [OutW-1:0] extended;

  assign extended = OutW'(data_i);

  // The addend is one more operand of the shift-add, so that a loop sum is a single carry-save
  // tree with one carry-propagate add.
  if (AltCoef == 0) begin : g_single
    logic unused_alternate;

    assign unused_alternate = alternate_i;

    always_comb begin
      sum_o = '0;
      for (int position = 0; position < CoefW; position++) begin
        if (Digits[position] > 0) begin
          sum_o = sum_o + (extended <<< position);
        end else if (Digits[position] < 0) begin
          sum_o = sum_o - (extended <<< position);
        end
      end
      sum_o = sum_o + (carry_i ? CarryTerm : '0) + addend_i + OffsetTerm;
    end
  end else begin : g_dual
    logic unused_carry;

    assign unused_carry = carry_i;

    // Each position adds and subtracts a gated term, so the sum stays one multi-operand add,
    // which synthesis builds as a carry-save tree, and only the terms depend on the choice.
    function automatic logic signed [OutW-1:0] term(int position, int sign, logic alternate,
                                                    logic signed [OutW-1:0] value);
      int digit;
      digit = alternate ? AltDigits[position] : Digits[position];
      return (digit == sign) ? (value <<< position) : '0;
    endfunction

    always_comb begin
      sum_o = '0;
      for (int position = 0; position < CoefW; position++) begin
        if (Digits[position] != 0 || AltDigits[position] != 0) begin
          sum_o = sum_o + term(position, 1, alternate_i, extended) -
              term(position, -1, alternate_i, extended);
        end
      end
      sum_o = sum_o + addend_i;
    end
  end

endmodule
