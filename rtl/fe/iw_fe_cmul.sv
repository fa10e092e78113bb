module iw_fe_cmul #(
    parameter int unsigned InW = 20,
    parameter int unsigned OutW = 36,
    parameter longint unsigned Coef = 64'd1,
    // second coefficient taken while alternate_i is set, zero for none
    parameter longint unsigned AltCoef = 64'd0
) (
    input  logic signed [ InW-1:0] data_i,
    input  logic                   alternate_i,
    output logic signed [OutW-1:0] product_o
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
  localparam digits_t AltDigits = csd_digits(AltCoef);

  logic signed [OutW-1:0] extended;

  assign extended = OutW'(data_i);

  // shift-add
  if (AltCoef == 0) begin : g_single
    logic unused_alternate;

    assign unused_alternate = alternate_i;

    always_comb begin
      product_o = '0;
      for (int position = 0; position < CoefW; position++) begin
        if (Digits[position] > 0) begin
          product_o = product_o + (extended <<< position);
        end else if (Digits[position] < 0) begin
          product_o = product_o - (extended <<< position);
        end
      end
    end
  end else begin : g_dual
    // Each position adds and subtracts a gated term, so the sum stays one multi-operand add,
    // which synthesis builds as a carry-save tree, and only the terms depend on the choice.
    function automatic logic signed [OutW-1:0] term(int position, int sign, logic alternate,
                                                    logic signed [OutW-1:0] value);
      int digit;
      digit = alternate ? AltDigits[position] : Digits[position];
      return (digit == sign) ? (value <<< position) : '0;
    endfunction

    always_comb begin
      product_o = '0;
      for (int position = 0; position < CoefW; position++) begin
        if (Digits[position] != 0 || AltDigits[position] != 0) begin
          product_o = product_o + term(position, 1, alternate_i, extended) -
              term(position, -1, alternate_i, extended);
        end
      end
    end
  end

endmodule
