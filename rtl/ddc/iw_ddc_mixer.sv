module iw_ddc_mixer
  import iw_pkg::*;
  import iw_ddc_coef_pkg::*;
  import iw_ddc_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                valid_i,
    input  logic      [FeW-1:0] data_i,
    input  fe_plan_t            plan_i,
    input  logic                restart_i,
    output mix_cplx_t           mix_o
);

  `include "iw_assert.svh"

  // The rotated sample stays below 2^(FeW + GuardBits - 1) x 1.65 in magnitude, so the
  // iterations carry one bit fewer than the mixer output.
  localparam int unsigned CordicW = MixW - 1;

  typedef logic signed [CordicW-1:0] mix_t;
  typedef logic signed [AngleW-1:0] angle_t;

  localparam int unsigned LowW = FreqWordW / 2;
  localparam int unsigned HighW = FreqWordW - LowW;

  logic [LowW-1:0] phase_low_q;
  logic [LowW:0] low_sum;
  logic carry_q;
  logic [HighW-1:0] word_high_q;
  logic restart_q;
  logic [HighW-1:0] phase_high_q;
  logic [AngleW-HighW-1:0] phase_low_delay_q;
  logic run;
  logic signed [FeW-1:0] sample_q;
  logic [AngleW-1:0] angle;
  logic invert_q;

  logic [AngleW-1:0] rounded;
  logic [1:0] quadrant;
  mix_t scaled;

  logic [1:0] quadrant_q;
  mix_t plus_q;
  mix_t minus_q;
  logic x_first_positive;
  logic y_first_positive;
  mix_t x_q[1:CordicStages];
  mix_t y_q[1:CordicStages];
  angle_t z_q[CordicStages];
  logic invert_pipe_q[CordicStages+1];
  mix_cplx_t mix_q;

  // phase accumulator, split so that nco_word passes only a 16-bit adder
  // before a register. the upper half runs one clock behind and meets a
  // delayed copy of the lower half in the cycle the angle is used.
  assign low_sum = {1'b0, phase_low_q} + {1'b0, plan_i.nco_word[LowW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_low_q       <= '0;
      carry_q           <= 1'b0;
      word_high_q       <= '0;
      restart_q         <= 1'b0;
      phase_high_q      <= '0;
      phase_low_delay_q <= '0;
    end else begin
      if (restart_i) begin
        phase_low_q <= '0;
        carry_q     <= 1'b0;
      end else begin
        phase_low_q <= low_sum[LowW-1:0];
        carry_q     <= low_sum[LowW];
      end
      word_high_q <= plan_i.nco_word[FreqWordW-1-:HighW];
      restart_q   <= restart_i;
      if (restart_q) begin
        phase_high_q <= '0;
      end else begin
        phase_high_q <= phase_high_q + word_high_q + HighW'(carry_q);
      end
      phase_low_delay_q <= phase_low_q[LowW-1-:AngleW-HighW];
    end
  end

  assign angle = {phase_high_q, phase_low_delay_q};

  // input register
  assign run   = valid_i && plan_i.ok && !restart_i;

  always_ff @(posedge clk_i) begin
    sample_q <= run ? signed'(data_i) : '0;
    invert_q <= plan_i.invert;
  end

  // quadrant, rounded to the nearest quarter turn
  assign rounded  = angle + AngleW'(1 << (AngleW - 3));
  assign quadrant = rounded[AngleW-1-:2];
  assign scaled   = mix_t'(sample_q) <<< GuardBits;

  always_ff @(posedge clk_i) begin
    quadrant_q <= quadrant;
    plus_q <= scaled;
    minus_q <= -scaled;
    z_q[0] <= angle_t'(signed'({~rounded[AngleW-3], rounded[AngleW-4:0]}));
    invert_pipe_q[0] <= invert_q;
  end

  logic negative[CordicStages];

  always_comb begin
    for (int i = 0; i < CordicStages; i++) begin
      negative[i] = z_q[i][AngleW-1];
    end
  end

  // The quarter-turn rotation leaves X0 or Y0 at zero, so the first iteration only gives each
  // word the sign of the scaled sample and needs no adder.
  always_comb begin
    unique case (quadrant_q)
      2'd0: begin
        x_first_positive = 1'b1;
        y_first_positive = negative[0];
      end
      2'd1: begin
        x_first_positive = negative[0];
        y_first_positive = 1'b0;
      end
      2'd2: begin
        x_first_positive = 1'b0;
        y_first_positive = !negative[0];
      end
      default: begin
        x_first_positive = !negative[0];
        y_first_positive = 1'b1;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    x_q[1] <= x_first_positive ? plus_q : minus_q;
    y_q[1] <= y_first_positive ? plus_q : minus_q;
    invert_pipe_q[1] <= invert_pipe_q[0];
  end

  // cordic iterations, rotating by -z. a subtraction is written as an addition between
  // inversions, a - b = ~(~a + b), so that each stage holds one adder per word.
  mix_t x_in[1:CordicStages-1], y_in[1:CordicStages-1];
  mix_t x_sum[1:CordicStages-1], y_sum[1:CordicStages-1];

  always_comb begin
    for (int i = 1; i < CordicStages; i++) begin
      x_in[i]  = negative[i] ? ~x_q[i] : x_q[i];
      y_in[i]  = negative[i] ? y_q[i] : ~y_q[i];
      x_sum[i] = x_in[i] + (y_q[i] >>> i);
      y_sum[i] = y_in[i] + (x_q[i] >>> i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 1; i < CordicStages; i++) begin
      x_q[i+1] <= negative[i] ? ~x_sum[i] : x_sum[i];
      y_q[i+1] <= negative[i] ? y_sum[i] : ~y_sum[i];
      invert_pipe_q[i+1] <= invert_pipe_q[i];
    end
  end

  // The residual angle shrinks with every iteration, |z_(i+1)| <= max(A_i, |z_i| - A_i), so each
  // angle adder is only as wide as that bound needs. The upper bits are sign copies.
  function automatic int unsigned angle_bound(int unsigned stage);
    int unsigned bound = 1 << (AngleW - 3);
    for (int unsigned i = 0; i < stage; i++) begin
      bound = (bound > 2 * Atan[i]) ? bound - Atan[i] : Atan[i];
    end
    return bound;
  endfunction

  for (genvar i = 0; i + 1 < CordicStages; i++) begin : g_angle
    localparam angle_t Bound = angle_t'(angle_bound(i));
    localparam int unsigned NextW = $clog2(angle_bound(i + 1) + 1) + 1;

    logic signed [NextW-1:0] next;

    assign next = NextW'(z_q[i]) + (negative[i] ? NextW'(Atan[i]) : -NextW'(Atan[i]));

    always_ff @(posedge clk_i) begin
      z_q[i+1] <= angle_t'(next);
    end

    `IW_ASSERT(AngleFits,
               (z_q[i] > Bound) || (z_q[i] < -Bound) ||
                          (angle_t'(next) == z_q[i] + (negative[i] ? angle_t'(Atan[i]) : -angle_t'(Atan[i]))))
  end

  // conjugation
  always_ff @(posedge clk_i) begin
    mix_q.re <= MixW'(x_q[CordicStages]);
    mix_q.im <= MixW'(invert_pipe_q[CordicStages] ? -y_q[CordicStages] : y_q[CordicStages]);
  end

  assign mix_o = mix_q;

  `IW_ASSERT_KNOWN(PhaseKnown, {phase_high_q, phase_low_q})

endmodule
