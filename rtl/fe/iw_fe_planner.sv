module iw_fe_planner
  import iw_pkg::*;
  import iw_fe_coef_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     restart_i,
    input  logic                     enable_i,
    input  logic     [FreqWordW-1:0] center_freq_i,
    output fe_plan_t                 plan_o,
    output logic                     run_o
);

  `include "iw_assert.svh"

  typedef logic [FreqWordW-1:0] word_t;

  typedef struct packed {
    logic      valid;
    logic      enable;
    logic      fail;
    logic      invert;
    filt_sel_e stage1;
    filt_sel_e stage2;
    word_t     freq;
  } step_t;

  // accepted band of one stage with input rate 2^(32 - level), low and high ends
  typedef struct packed {
    word_t lp_low;
    word_t lp_high;
    word_t bp_low;
    word_t bp_high;
    word_t hp_low;
    word_t hp_high;
    word_t eighth;
    word_t half;
  } limits_t;

  // The DDC halfbands reject the carrier's own mirror only when the residual lies between an eighth
  // and three eighths of the stage-2 output rate, so stage 2 accepts no residual outside.
  localparam longint unsigned ResidualLow = 64'd1 << (FreqWordW - 5);
  localparam longint unsigned ResidualHigh = 64'd3 << (FreqWordW - 5);

  function automatic longint unsigned larger(longint unsigned a, longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint unsigned smaller(longint unsigned a, longint unsigned b);
    return (a < b) ? a : b;
  endfunction

  function automatic limits_t stage_limits(int unsigned level);
    limits_t limits;
    longint unsigned rate;
    longint unsigned edge_freq;
    longint unsigned margin;
    longint unsigned low;
    longint unsigned high;
    rate = 64'd1 << (FreqWordW - level);
    edge_freq = 64'(LpEdge) >> level;
    margin = 64'(BpMargin) >> level;
    low = (level == 0) ? 64'd0 : ResidualLow;
    high = (level == 0) ? rate / 2 : ResidualHigh;
    limits.lp_low = word_t'(larger(64'(HalfBand), low));
    limits.lp_high = word_t'(smaller(edge_freq - 64'(HalfBand), high));
    limits.bp_low = word_t'(larger(rate / 8 + margin + 64'(HalfBand), rate / 8 + low));
    limits.bp_high = word_t'(smaller(3 * rate / 8 - margin - 64'(HalfBand), rate / 8 + high));
    limits.hp_low = word_t'(larger(rate / 2 - edge_freq + 64'(HalfBand), rate / 2 - high));
    limits.hp_high = word_t'(smaller(rate / 2 - 64'(HalfBand), rate / 2 - low));
    limits.eighth = word_t'(rate / 8);
    limits.half = word_t'(rate / 2);
    return limits;
  endfunction

  localparam limits_t Stage1Limits = stage_limits(0);
  localparam limits_t Stage2Limits = stage_limits(1);

  function automatic logic in_range(word_t freq, word_t low, word_t high);
    return freq >= low && freq <= high;
  endfunction

  // a stage-1 output frequency that stage 2 can take
  function automatic logic onward(word_t freq);
    return in_range(freq, Stage2Limits.lp_low, Stage2Limits.lp_high) ||
        in_range(freq, Stage2Limits.bp_low, Stage2Limits.bp_high) ||
        in_range(freq, Stage2Limits.hp_low, Stage2Limits.hp_high);
  endfunction

  // lowpass first, then bandpass, then highpass, at stage 1 only where stage 2 has a plan
  function automatic step_t choose(step_t in, limits_t limits, logic second);
    step_t out;
    filt_sel_e pick;
    word_t bp_freq;
    word_t hp_freq;
    out = in;
    pick = FiltLp;
    bp_freq = in.freq - limits.eighth;
    hp_freq = limits.half - in.freq;
    if (in_range(in.freq, limits.lp_low, limits.lp_high) && (second || onward(in.freq))) begin
      pick = FiltLp;
    end else if (in_range(
            in.freq, limits.bp_low, limits.bp_high
        ) && (second || onward(
            bp_freq
        ))) begin
      pick = FiltBp;
      out.freq = bp_freq;
    end else if (in_range(
            in.freq, limits.hp_low, limits.hp_high
        ) && (second || onward(
            hp_freq
        ))) begin
      pick = FiltHp;
      out.freq = hp_freq;
      out.invert = !in.invert;
    end else begin
      out.fail = 1'b1;
    end
    if (second) begin
      out.stage2 = pick;
    end else begin
      out.stage1 = pick;
    end
    return out;
  endfunction

  step_t    request_q;
  step_t    first_q;
  step_t    second_q;
  fe_plan_t plan_q;
  logic     run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      first_q   <= '0;
      second_q  <= '0;
      plan_q    <= '0;
      run_q     <= 1'b0;
    end else if (restart_i) begin
      // a restart cancels a computation in flight
      request_q <= '{
          valid: 1'b1,
          enable: enable_i,
          fail: 1'b0,
          invert: 1'b0,
          stage1: FiltLp,
          stage2: FiltLp,
          freq: center_freq_i
      };
      first_q <= '0;
      second_q <= '0;
      plan_q <= '0;
      run_q <= 1'b0;
    end else begin
      request_q <= '0;
      first_q   <= request_q.valid ? choose(request_q, Stage1Limits, 1'b0) : '0;
      second_q  <= (first_q.valid && !first_q.fail) ? choose(first_q, Stage2Limits, 1'b1) : first_q;
      if (second_q.valid) begin
        if (!second_q.enable) begin
          plan_q <= '0;
          run_q  <= 1'b0;
        end else if (second_q.fail) begin
          plan_q       <= '0;
          plan_q.error <= 1'b1;
          run_q        <= 1'b0;
        end else begin
          plan_q.ok       <= 1'b1;
          plan_q.error    <= 1'b0;
          plan_q.stage1   <= second_q.stage1;
          plan_q.stage2   <= second_q.stage2;
          plan_q.invert   <= second_q.invert;
          plan_q.nco_word <= second_q.freq << 2;
          run_q           <= 1'b1;
        end
      end
    end
  end

  assign plan_o = plan_q;
  assign run_o  = run_q;

  `IW_ASSERT(OkOrError, !(plan_q.ok && plan_q.error))
  `IW_ASSERT(RunMeansOk, run_q == plan_q.ok)
  `IW_ASSERT(
      QuietWhenNotOk,
      !plan_q.ok |-> (plan_q.stage1 == FiltLp && plan_q.stage2 == FiltLp && !plan_q.invert && plan_q.nco_word == '0))
  `IW_ASSERT(
      ResidualInRange,
      !plan_q.ok || (plan_q.nco_word >= word_t'(ResidualLow << 2) && plan_q.nco_word <= word_t'(ResidualHigh << 2)))

endmodule
