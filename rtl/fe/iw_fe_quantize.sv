module iw_fe_quantize #(
    parameter int unsigned SumW   = 36,
    parameter int unsigned ShiftW = 14,
    parameter int unsigned DataW  = 20
) (
    input  logic signed [ SumW-1:0] sum_i,
    output logic signed [DataW-1:0] data_o,
    output logic signed [DataW-1:0] base_o,
    output logic                    carry_o
);

  `include "iw_assert.svh"

  localparam int unsigned HighW = SumW - ShiftW;
  localparam logic signed [HighW-1:0] MaxValue = HighW'((64'sd1 <<< (DataW - 1)) - 1);
  localparam logic signed [HighW-1:0] MinValue = -HighW'(64'sd1 <<< (DataW - 1));

  logic signed [HighW-1:0] floor_value;
  logic                    round_up;
  logic                    above;
  logic                    below;
  logic        [DataW-1:0] truncated;

  // truncate toward zero
  // A negative quotient with a nonzero remainder moves up by one. The range checks are made on
  // the floor, in parallel with that increment, so that they do not wait for its carry.
  assign floor_value = sum_i[SumW-1:ShiftW];
  assign round_up    = sum_i[SumW-1] && sum_i[ShiftW-1:0] != '0;
  assign truncated   = floor_value[DataW-1:0] + DataW'(round_up);

  // saturate, a value moved up is never above the range, and a floor below the range gives
  // MinValue whether it moves up or not
  assign above = floor_value > MaxValue;
  assign below = floor_value < MinValue;

  always_comb begin
    if (above) begin
      data_o = MaxValue[DataW-1:0];
    end else if (below) begin
      data_o = MinValue[DataW-1:0];
    end else begin
      data_o = truncated;
    end
  end

  // the same result as base_o + carry_o, for a loop that adds the increment in its next product
  always_comb begin
    if (above) begin
      base_o  = MaxValue[DataW-1:0];
      carry_o = 1'b0;
    end else if (below) begin
      base_o  = MinValue[DataW-1:0];
      carry_o = 1'b0;
    end else begin
      base_o  = floor_value[DataW-1:0];
      carry_o = round_up;
    end
  end

  if (HighW <= DataW) begin : g_width_check
    $error("quotient of %0d bits is not wider than the %0d-bit result", HighW, DataW);
  end

endmodule
