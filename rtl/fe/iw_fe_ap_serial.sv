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
  logic signed [DataW-1:0] output_q;
  logic signed [DataW-1:0] output_d;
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
  iw_fe_cmul #(
      .InW   (DataW),
      .OutW  (SumW),
      .Coef  (Coef),
      .Negate(1'b1)
  ) u_output_mul (
      .data_i     (output_q),
      .carry_i    (1'b0),
      .alternate_i(1'b0),
      .addend_i   (feed_q),
      .sum_o      (sum)
  );

  logic signed [DataW-1:0] unused_base;
  logic                    unused_carry;

  iw_fe_quantize #(
      .SumW  (SumW),
      .ShiftW(CoefFracW),
      .DataW (DataW)
  ) u_quantize (
      .sum_i  (sum),
      .data_o (output_d),
      .base_o (unused_base),
      .carry_o(unused_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_q  <= '0;
      feed_q   <= '0;
      output_q <= '0;
    end else if (clear_i) begin
      input_q  <= '0;
      feed_q   <= '0;
      output_q <= '0;
    end else if (enable_i) begin
      input_q  <= data_i;
      feed_q   <= feed_d;
      output_q <= output_d;
    end
  end

  assign data_o = output_q;

  // zero state stays zero under zero input
  `IW_ASSERT(
      ZeroHolds,
      (enable_i && !clear_i && data_i == '0 && input_q == '0 && feed_q == '0 && output_q == '0) |=> (output_q == '0))

endmodule
