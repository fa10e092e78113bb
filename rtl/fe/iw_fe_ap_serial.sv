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
  localparam logic signed [SumW-1:0] MaxValue = SumW'((64'sd1 <<< (DataW - 1)) - 1);
  localparam logic signed [SumW-1:0] MinValue = -SumW'(64'sd1 <<< (DataW - 1));

  logic signed [DataW-1:0] input_q;
  logic signed [DataW-1:0] output_q;
  logic signed [DataW-1:0] output_d;
  logic signed [ SumW-1:0] feed_d;
  logic signed [ SumW-1:0] feed_q;
  logic signed [ SumW-1:0] input_term;
  logic signed [ SumW-1:0] output_term;
  logic signed [ SumW-1:0] sum;
  logic signed [ SumW-1:0] truncated;

  // feed-forward part, outside the loop
  iw_fe_cmul #(
      .InW (DataW),
      .OutW(SumW),
      .Coef(Coef)
  ) u_input_mul (
      .data_i     (data_i),
      .alternate_i(1'b0),
      .product_o  (input_term)
  );

  assign feed_d = input_term + (SumW'(input_q) <<< CoefFracW);

  // loop
  iw_fe_cmul #(
      .InW (DataW),
      .OutW(SumW),
      .Coef(Coef)
  ) u_output_mul (
      .data_i     (output_q),
      .alternate_i(1'b0),
      .product_o  (output_term)
  );

  assign sum = feed_q - output_term;

  // truncate toward zero, then saturate
  always_comb begin
    truncated = sum >>> CoefFracW;
    if (sum < 0 && sum[CoefFracW-1:0] != '0) begin
      truncated = truncated + SumW'(1);
    end
    if (truncated > MaxValue) begin
      output_d = MaxValue[DataW-1:0];
    end else if (truncated < MinValue) begin
      output_d = MinValue[DataW-1:0];
    end else begin
      output_d = truncated[DataW-1:0];
    end
  end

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
