module iw_fe_cmul #(
    parameter int unsigned InW = 20,
    parameter int unsigned OutW = 36,
    parameter longint unsigned Coef = 64'd1
) (
    input  logic signed [ InW-1:0] data_i,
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

  logic signed [OutW-1:0] extended;

  assign extended = OutW'(data_i);

  // shift-add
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

endmodule
