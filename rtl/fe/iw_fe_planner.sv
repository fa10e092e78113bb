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

  // band limits of one stage with input rate 2^(32 - level)
  typedef struct packed {
    word_t lp_high;
    word_t bp_low;
    word_t bp_high;
    word_t hp_low;
    word_t hp_high;
    word_t eighth;
    word_t half;
  } limits_t;

  function automatic limits_t stage_limits(int unsigned level);
    limits_t limits;
    longint unsigned rate;
    longint unsigned edge_freq;
    longint unsigned margin;
    rate = 64'd1 << (FreqWordW - level);
    edge_freq = 64'(LpEdge) >> level;
    margin = 64'(BpMargin) >> level;
    limits.lp_high = word_t'(edge_freq - 64'(HalfBand));
    limits.bp_low = word_t'(rate / 8 + margin + 64'(HalfBand));
    limits.bp_high = word_t'(3 * rate / 8 - margin - 64'(HalfBand));
    limits.hp_low = word_t'(rate / 2 - edge_freq + 64'(HalfBand));
    limits.hp_high = word_t'(rate / 2 - 64'(HalfBand));
    limits.eighth = word_t'(rate / 8);
    limits.half = word_t'(rate / 2);
    return limits;
  endfunction

  localparam limits_t Stage1Limits = stage_limits(0);
  localparam limits_t Stage2Limits = stage_limits(1);

  // lowpass first, then bandpass, then highpass
  function automatic step_t choose(step_t in, limits_t limits, logic second);
    step_t out;
    filt_sel_e pick;
    out  = in;
    pick = FiltLp;
    if (in.freq >= HalfBand && in.freq <= limits.lp_high) begin
      pick = FiltLp;
    end else if (in.freq >= limits.bp_low && in.freq <= limits.bp_high) begin
      pick = FiltBp;
      out.freq = in.freq - limits.eighth;
    end else if (in.freq >= limits.hp_low && in.freq <= limits.hp_high) begin
      pick = FiltHp;
      out.freq = limits.half - in.freq;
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

endmodule
