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
  localparam int unsigned DifferenceW = DataW + 1;

  // samples n-2 (phase 0) and n-1 (phase 1) of the previous clock
  logic        [1:0][DataW-1:0]            previous_q;
  logic signed [1:0][ SumW-1:0]            now_q;
  logic signed [1:0][ SumW-1:0]            now_d;
  logic        [1:0][DataW-1:0]            middle_q;
  logic        [1:0][DataW-1:0]            middle_d;
  logic signed [1:0][ SumW-1:0]            feed_q;
  logic signed [1:0][ SumW-1:0]            feed_d;
  logic        [1:0][DataW-1:0]            base_q;
  logic        [1:0][DataW-1:0]            base_d;
  logic        [1:0]                       carry_q;
  logic        [1:0]                       carry_d;
  logic        [1:0][DataW-1:0]            output_q;
  logic        [1:0][DataW-1:0]            output_d;

  // history seen by each phase, index 0 is x[n], 1 is x[n-1], 2 is x[n-2]
  logic signed [1:0][      2:0][DataW-1:0] history;

  assign history[0] = {previous_q[0], previous_q[1], data_i[0]};
  assign history[1] = {previous_q[1], data_i[0], data_i[1]};

  for (genvar phase = 0; phase < 2; phase++) begin : g_phase
    logic signed [DifferenceW-1:0] difference;
    logic signed [       SumW-1:0] sum;
    logic signed [      DataW-1:0] unused_data;

    // The feed-forward term 2^14 C (x[n] - x[n-2]) + (2^28 - C^2) x[n-1] takes two clocks. The
    // first forms the product of the difference, the second adds the product of x[n-1].
    assign difference = DifferenceW'(signed'(history[phase][0])) -
        DifferenceW'(signed'(history[phase][2]));
    assign middle_d[phase] = history[phase][1];

    iw_fe_cmul #(
        .InW (DifferenceW),
        .OutW(SumW),
        .Coef(CoefShifted)
    ) u_now_mul (
        .data_i     (difference),
        .carry_i    (1'b0),
        .alternate_i(1'b0),
        .addend_i   ('0),
        .sum_o      (now_d[phase])
    );

    iw_fe_cmul #(
        .InW (DataW),
        .OutW(SumW),
        .Coef(Complement)
    ) u_last_mul (
        .data_i     (middle_q[phase]),
        .carry_i    (1'b0),
        .alternate_i(1'b0),
        .addend_i   (now_q[phase]),
        .sum_o      (feed_d[phase])
    );

    // loop over two samples
    // The loop holds y[n-2] as base_q + carry_q and multiplies both parts, so the increment of
    // the truncation stays out of the loop. It is added on the way to the output register.
    iw_fe_cmul #(
        .InW (DataW),
        .OutW(SumW),
        .Coef(CoefSquare)
    ) u_loop_mul (
        .data_i     (base_q[phase]),
        .carry_i    (carry_q[phase]),
        .alternate_i(1'b0),
        .addend_i   (feed_q[phase]),
        .sum_o      (sum)
    );

    iw_fe_quantize #(
        .SumW  (SumW),
        .ShiftW(ShiftW),
        .DataW (DataW)
    ) u_quantize (
        .sum_i  (sum),
        .data_o (unused_data),
        .base_o (base_d[phase]),
        .carry_o(carry_d[phase])
    );

    assign output_d[phase] = base_q[phase] + DataW'(carry_q[phase]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q <= '0;
      now_q      <= '0;
      middle_q   <= '0;
      feed_q     <= '0;
      base_q     <= '0;
      carry_q    <= '0;
      output_q   <= '0;
    end else begin
      previous_q <= data_i;
      now_q      <= now_d;
      middle_q   <= middle_d;
      feed_q     <= feed_d;
      base_q     <= base_d;
      carry_q    <= carry_d;
      output_q   <= output_d;
    end
  end

  assign data_o = output_q;

  `IW_ASSERT(
      ZeroHolds,
      (data_i == '0 && previous_q == '0 && now_q == '0 && middle_q == '0 && feed_q == '0 && base_q == '0 && carry_q == '0) |=> (base_q == '0 && carry_q == '0))

  // the increment applies to a negative base only, so base_q + carry_q never wraps
  for (genvar phase = 0; phase < 2; phase++) begin : g_carry_check
    `IW_ASSERT(CarryOnNegative, !carry_q[phase] || base_q[phase][DataW-1])
  end

endmodule
