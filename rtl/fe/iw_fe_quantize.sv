module iw_fe_quantize #(
    parameter int unsigned SumW = 36,
    parameter int unsigned ShiftW = 14,
    parameter int unsigned DataW = 20
) (
    input  logic signed [ SumW-1:0] sum_i,
    output logic signed [DataW-1:0] data_o
);

  `include "iw_assert.svh"

  localparam int unsigned HighW = SumW - ShiftW;
  localparam logic signed [HighW-1:0] MaxValue = HighW'((64'sd1 <<< (DataW - 1)) - 1);
  localparam logic signed [HighW-1:0] MinValue = -HighW'(64'sd1 <<< (DataW - 1));

  logic signed [HighW-1:0] floor_value;
  logic                    round_up;
  logic signed [HighW-1:0] truncated;

  // truncate toward zero
  // The increment is done at the width of the quotient. It cannot overflow there, because it
  // only applies to a negative floor.
  assign floor_value = sum_i[SumW-1:ShiftW];
  assign round_up    = sum_i[SumW-1] && sum_i[ShiftW-1:0] != '0;
  assign truncated   = floor_value + HighW'(round_up);

  // saturate
  always_comb begin
    if (truncated > MaxValue) begin
      data_o = MaxValue[DataW-1:0];
    end else if (truncated < MinValue) begin
      data_o = MinValue[DataW-1:0];
    end else begin
      data_o = truncated[DataW-1:0];
    end
  end

  if (HighW <= DataW) begin : g_width_check
    $error("quotient of %0d bits is not wider than the %0d-bit result", HighW, DataW);
  end

endmodule
