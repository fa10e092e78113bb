module iw_fe_ap_serial #(
    parameter int unsigned DataW = 20,
    parameter int unsigned CoefFracW = 14,
    parameter longint unsigned Coef = 64'd8192
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    enable_i,
    input  logic signed [DataW-1:0] data_i,
    output logic signed [DataW-1:0] data_o
);

  `include "iw_assert.svh"

  localparam int unsigned SumW = DataW + CoefFracW + 2;

  logic signed [DataW-1:0] input_q;
  logic signed [DataW-1:0] base_q;
  logic signed [DataW-1:0] base_d;
  logic                    carry_q;
  logic                    carry_d;
  logic signed [ SumW-1:0] feed_d;
  logic signed [ SumW-1:0] feed_q;
  logic signed [ SumW-1:0] sum;

  // feed-forward part, outside the loop
  iw_fe_cmul #(
      .InW (DataW),
      .OutW(SumW),
      .Coef(Coef)
  ) u_input_mul (
      .data_i     (data_i),
      .carry_i    (1'b0),
      .alternate_i(1'b0),
      .addend_i   (SumW'(input_q) <<< CoefFracW),
      .sum_o      (feed_d)
  );

  // loop
  // The output is held as base_q + carry_q and both parts are multiplied, so the increment of
  // the truncation stays out of the loop.
  iw_fe_cmul #(
      .InW   (DataW),
      .OutW  (SumW),
      .Coef  (Coef),
      .Negate(1'b1)
  ) u_output_mul (
      .data_i     (base_q),
      .carry_i    (carry_q),
      .alternate_i(1'b0),
      .addend_i   (feed_q),
      .sum_o      (sum)
  );

  logic signed [DataW-1:0] unused_data;

  iw_fe_quantize #(
      .SumW  (SumW),
      .ShiftW(CoefFracW),
      .DataW (DataW)
  ) u_quantize (
      .sum_i  (sum),
      .data_o (unused_data),
      .base_o (base_d),
      .carry_o(carry_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_q <= '0;
      feed_q  <= '0;
      base_q  <= '0;
      carry_q <= '0;
    end else if (clear_i) begin
      input_q <= '0;
      feed_q  <= '0;
      base_q  <= '0;
      carry_q <= '0;
    end else if (enable_i) begin
      input_q <= data_i;
      feed_q  <= feed_d;
      base_q  <= base_d;
      carry_q <= carry_d;
    end
  end

  // the increment applies to a negative base only, so this never wraps
  assign data_o = base_q + DataW'(carry_q);

  // zero state stays zero under zero input
  `IW_ASSERT(
      ZeroHolds,
      (enable_i && !clear_i && data_i == '0 && input_q == '0 && feed_q == '0 && base_q == '0 && carry_q == '0) |=> (base_q == '0 && carry_q == '0))

  `IW_ASSERT(CarryOnNegative, !carry_q || base_q[DataW-1])

endmodule
