module iw_fe_ap_lookahead #(
    parameter int unsigned DataW = 20,
    parameter int unsigned CoefFracW = 14,
    parameter longint unsigned Coef = 64'd8192,
    // fraction bits of the loop sum below the section word
    parameter int unsigned GuardW = 6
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
  localparam int unsigned DropW = ShiftW - GuardW;
  localparam int unsigned LoopW = DataW + GuardW + 2;
  localparam longint HalfStep = 64'sd1 <<< (DropW - 1);

  // samples n-2 (phase 0) and n-1 (phase 1) of the previous clock
  logic        [1:0][      DataW-1:0]            previous_q;
  logic signed [1:0][DifferenceW-1:0]            difference_q;
  logic signed [1:0][DifferenceW-1:0]            difference_d;
  logic signed [1:0][       SumW-1:0]            last_q;
  logic signed [1:0][       SumW-1:0]            last_d;
  logic signed [1:0][      LoopW-1:0]            feed_q;
  logic signed [1:0][      LoopW-1:0]            feed_d;
  logic        [1:0][      DataW-1:0]            base_q;
  logic        [1:0][      DataW-1:0]            base_d;
  logic        [1:0]                             carry_q;
  logic        [1:0]                             carry_d;
  logic        [1:0][      DropW-1:0]            fix_q;
  logic        [1:0][      DropW-1:0]            fix_d;
  logic        [1:0][      DataW-1:0]            output_q;
  logic        [1:0][      DataW-1:0]            output_d;

  // history seen by each phase, index 0 is x[n], 1 is x[n-1], 2 is x[n-2]
  logic signed [1:0][            2:0][DataW-1:0] history;

  assign history[0] = {previous_q[0], previous_q[1], data_i[0]};
  assign history[1] = {previous_q[1], data_i[0], data_i[1]};

  for (genvar phase = 0; phase < 2; phase++) begin : g_phase
    logic signed [ SumW-1:0] feed_exact;
    logic signed [LoopW-1:0] sum;
    logic signed [DataW-1:0] unused_data;
    logic        [DropW-1:0] unused_feed;

    // The feed-forward term 2^14 C (x[n] - x[n-2]) + (2^28 - C^2) x[n-1] takes two clocks. The
    // first forms the difference and the product of x[n-1] side by side, so that no add comes
    // ahead of a tree. The second adds the product of the difference and rounds to the guard
    // bits.
    assign difference_d[phase] = DifferenceW'(signed'(history[phase][0])) -
        DifferenceW'(signed'(history[phase][2]));

    iw_fe_cmul #(
        .InW (DataW),
        .OutW(SumW),
        .Coef(Complement)
    ) u_last_mul (
        .data_i     (history[phase][1]),
        .carry_i    (1'b0),
        .alternate_i(1'b0),
        .addend_i   ('0),
        .sum_o      (last_d[phase])
    );

    iw_fe_cmul #(
        .InW   (DifferenceW),
        .OutW  (SumW),
        .Coef  (CoefShifted),
        .Offset(HalfStep)
    ) u_now_mul (
        .data_i     (difference_q[phase]),
        .carry_i    (1'b0),
        .alternate_i(1'b0),
        .addend_i   (last_q[phase]),
        .sum_o      (feed_exact)
    );

    assign feed_d[phase] = feed_exact[SumW-1:DropW];
    assign unused_feed   = feed_exact[DropW-1:0];

    // loop over two samples
    // The loop holds y[n-2] as base_q + carry_q and multiplies both parts, so the increment of
    // the truncation stays out of the loop. It is added on the way to the output register.
    // fix_q holds the correction bits of the floored terms, which depend on base_q and carry_q.
    iw_fe_guard_mul #(
        .DataW (DataW),
        .OutW  (LoopW),
        .Coef  (CoefSquare),
        .DropW (DropW),
        .GuardW(GuardW)
    ) u_loop_mul (
        .base_i  (base_q[phase]),
        .carry_i (carry_q[phase]),
        .fix_i   (fix_q[phase]),
        .addend_i(feed_q[phase]),
        .sum_o   (sum),
        .fix_o   (fix_d[phase])
    );

    iw_fe_quantize #(
        .SumW  (LoopW),
        .ShiftW(GuardW),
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
      previous_q   <= '0;
      difference_q <= '0;
      last_q       <= '0;
      feed_q       <= '0;
      base_q       <= '0;
      carry_q      <= '0;
      fix_q        <= '0;
      output_q     <= '0;
    end else begin
      previous_q   <= data_i;
      difference_q <= difference_d;
      last_q       <= last_d;
      feed_q       <= feed_d;
      base_q       <= base_d;
      carry_q      <= carry_d;
      fix_q        <= fix_d;
      output_q     <= output_d;
    end
  end

  assign data_o = output_q;

  `IW_ASSERT(
      ZeroHolds,
      (data_i == '0 && previous_q == '0 && difference_q == '0 && last_q == '0 && feed_q == '0 && base_q == '0 && carry_q == '0 && fix_q == '0) |=> (base_q == '0 && carry_q == '0 && fix_q == '0))

  // the increment applies to a negative base only, so base_q + carry_q never wraps
  for (genvar phase = 0; phase < 2; phase++) begin : g_carry_check
    `IW_ASSERT(CarryOnNegative, !carry_q[phase] || base_q[phase][DataW-1])
  end

endmodule
