module iw_fe_ap_lookahead #(
    parameter int unsigned DataW = 20,
    parameter int unsigned CoefFracW = 14,
    parameter longint unsigned Coef = 64'd8192
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [1:0][DataW-1:0] data_i,
    output logic [1:0][DataW-1:0] data_o
);

  `include "iw_assert.svh"

  // derived terms are exact products of the quantized coefficient
  localparam longint unsigned CoefSquare = Coef * Coef;
  localparam longint unsigned CoefShifted = Coef << CoefFracW;
  localparam longint unsigned Complement = (64'd1 << (2 * CoefFracW)) - CoefSquare;
  localparam int unsigned ShiftW = 2 * CoefFracW;
  localparam int unsigned SumW = DataW + ShiftW + 2;
  localparam logic signed [SumW-1:0] MaxValue = SumW'((64'sd1 <<< (DataW - 1)) - 1);
  localparam logic signed [SumW-1:0] MinValue = -SumW'(64'sd1 <<< (DataW - 1));

  // samples n-2 (phase 0) and n-1 (phase 1) of the previous clock
  logic        [1:0][DataW-1:0]            previous_q;
  logic signed [1:0][ SumW-1:0]            feed_q;
  logic signed [1:0][ SumW-1:0]            feed_d;
  logic        [1:0][DataW-1:0]            output_q;
  logic        [1:0][DataW-1:0]            output_d;

  // history seen by each phase, index 0 is x[n], 1 is x[n-1], 2 is x[n-2]
  logic signed [1:0][      2:0][DataW-1:0] history;

  assign history[0] = {previous_q[0], previous_q[1], data_i[0]};
  assign history[1] = {previous_q[1], data_i[0], data_i[1]};

  for (genvar phase = 0; phase < 2; phase++) begin : g_phase
    logic signed [SumW-1:0] now_term;
    logic signed [SumW-1:0] last_term;
    logic signed [SumW-1:0] oldest_term;
    logic signed [SumW-1:0] loop_term;
    logic signed [SumW-1:0] sum;
    logic signed [SumW-1:0] truncated;

    // feed-forward terms, pipelined before the loop
    iw_fe_cmul #(
        .InW (DataW),
        .OutW(SumW),
        .Coef(CoefShifted)
    ) u_now_mul (
        .data_i     (history[phase][0]),
        .alternate_i(1'b0),
        .product_o  (now_term)
    );

    iw_fe_cmul #(
        .InW (DataW),
        .OutW(SumW),
        .Coef(Complement)
    ) u_last_mul (
        .data_i     (history[phase][1]),
        .alternate_i(1'b0),
        .product_o  (last_term)
    );

    iw_fe_cmul #(
        .InW (DataW),
        .OutW(SumW),
        .Coef(CoefShifted)
    ) u_oldest_mul (
        .data_i     (history[phase][2]),
        .alternate_i(1'b0),
        .product_o  (oldest_term)
    );

    assign feed_d[phase] = now_term + last_term - oldest_term;

    // loop over two samples
    iw_fe_cmul #(
        .InW (DataW),
        .OutW(SumW),
        .Coef(CoefSquare)
    ) u_loop_mul (
        .data_i     (output_q[phase]),
        .alternate_i(1'b0),
        .product_o  (loop_term)
    );

    assign sum = feed_q[phase] + loop_term;

    always_comb begin
      truncated = sum >>> ShiftW;
      if (sum < 0 && sum[ShiftW-1:0] != '0) begin
        truncated = truncated + SumW'(1);
      end
      if (truncated > MaxValue) begin
        output_d[phase] = MaxValue[DataW-1:0];
      end else if (truncated < MinValue) begin
        output_d[phase] = MinValue[DataW-1:0];
      end else begin
        output_d[phase] = truncated[DataW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q <= '0;
      feed_q     <= '0;
      output_q   <= '0;
    end else begin
      previous_q <= data_i;
      feed_q     <= feed_d;
      output_q   <= output_d;
    end
  end

  assign data_o = output_q;

  `IW_ASSERT(
      ZeroHolds,
      (data_i == '0 && previous_q == '0 && feed_q == '0 && output_q == '0) |=> (output_q == '0))

endmodule
