module iw_fe_stage2
  import iw_pkg::*;
  import iw_fe_coef_pkg::*;
#(
    parameter int unsigned DataW = 20,
    parameter int unsigned FracW = 6
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             run_i,
    input  filt_sel_e                        stage1_i,
    input  filt_sel_e                        stage2_i,
    input  logic        [    1:0][DataW-1:0] lowpass_i,
    input  logic        [    1:0][DataW-1:0] highpass_i,
    input  logic        [    1:0][DataW-1:0] bandpass_i,
    input  logic        [    1:0]            phase_i,
    output logic signed [FeW-1:0]            data_o
);

  `include "iw_assert.svh"

  localparam int unsigned SumW = DataW + 2;
  // output keeps three fraction bits and includes the branch sum halving
  localparam int unsigned OutShift = FracW - 3 + 1;
  localparam logic signed [SumW-1:0] MaxValue = SumW'((64'sd1 <<< (FeW - 1)) - 1);
  localparam logic signed [SumW-1:0] MinValue = -SumW'(64'sd1 <<< (FeW - 1));
  // the halfband path is padded to the bandpass latency
  localparam int unsigned HbPad = 5;

  typedef logic [1:0][DataW-1:0] pair_t;

  function automatic logic [FeW-1:0] scale(logic signed [SumW-1:0] value);
    logic signed [SumW-1:0] rounded;
    rounded = (value + SumW'(1 << (OutShift - 1))) >>> OutShift;
    if (rounded > MaxValue) begin
      return MaxValue[FeW-1:0];
    end else if (rounded < MinValue) begin
      return MinValue[FeW-1:0];
    end
    return rounded[FeW-1:0];
  endfunction

  function automatic logic signed [SumW-1:0] extend(logic [DataW-1:0] value);
    return SumW'(signed'(value));
  endfunction

  logic clear;

  assign clear = !run_i;

  // input select
  pair_t       select_q;
  pair_t       previous_q;
  logic  [1:0] select_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q       <= '0;
      previous_q     <= '0;
      select_phase_q <= '0;
    end else begin
      select_phase_q <= phase_i;
      if (clear) begin
        select_q   <= '0;
        previous_q <= '0;
      end else begin
        previous_q <= select_q;
        unique case (stage1_i)
          FiltBp:  select_q <= bandpass_i;
          FiltHp:  select_q <= highpass_i;
          default: select_q <= lowpass_i;
        endcase
      end
    end
  end

  // sections of the four bandpass branches, the halfband runs on those of branches 0 and 1
  logic                              halfband;
  logic [3:0][Sections:0][DataW-1:0] chain;

  assign halfband = stage2_i != FiltBp;

  // U[4q], U[4q+1], U[4q-2], U[4q-1] for the bandpass, U[2r] and U[2r-1] for the halfband
  assign chain[0][0] = select_q[0];
  assign chain[1][0] = halfband ? previous_q[1] : select_q[1];
  assign chain[2][0] = previous_q[0];
  assign chain[3][0] = previous_q[1];

  for (genvar branch = 0; branch < 4; branch++) begin : g_branch
    for (genvar section = 0; section < Sections; section++) begin : g_section
      iw_fe_ap_single #(
          .DataW    (DataW),
          .CoefFracW(CoefFracW),
          .Coef     (64'(BpCoef[branch][section])),
          .HbCoef   (branch < 2 ? 64'(HbCoef[branch][section]) : 64'd0)
      ) u_section (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .clear_i   (clear),
          .halfband_i(halfband),
          .odd_pair_i(phase_i[0]),
          .data_i    (chain[branch][section]),
          .data_o    (chain[branch][section+1])
      );
    end
  end

  // combine
  logic signed [ SumW-1:0]          hb_sum;
  logic signed [ SumW-1:0]          hb_difference;
  logic signed [ SumW-1:0]          bp_even;
  logic signed [ SumW-1:0]          bp_odd;
  logic        [  FeW-1:0]          hb_d;
  logic        [HbPad-1:0][FeW-1:0] hb_q;
  logic                             bp_negate_q;
  logic                             bp_fresh_q;
  logic        [  FeW-1:0]          bp_odd_q;
  logic        [  FeW-1:0]          bp_d;
  logic        [  FeW-1:0]          out_q;
  logic                             bp_step;

  assign bp_step = !select_phase_q[0];

  assign hb_sum = extend(chain[0][Sections]) + extend(chain[1][Sections]);
  assign hb_difference = extend(chain[0][Sections]) - extend(chain[1][Sections]);
  assign hb_d = scale((stage2_i == FiltHp) ? hb_difference : hb_sum);

  always_comb begin
    bp_even = extend(chain[0][Sections]) - extend(chain[2][Sections]);
    bp_odd  = extend(chain[1][Sections]) - extend(chain[3][Sections]);
    if (bp_negate_q) begin
      bp_even = -bp_even;
      bp_odd  = -bp_odd;
    end
  end

  // even output right after the step, odd output one clock later
  assign bp_d = bp_fresh_q ? scale(bp_even) : bp_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hb_q        <= '0;
      bp_negate_q <= 1'b0;
      bp_fresh_q  <= 1'b0;
      bp_odd_q    <= '0;
      out_q       <= '0;
    end else if (clear) begin
      hb_q        <= '0;
      bp_negate_q <= 1'b0;
      bp_fresh_q  <= 1'b0;
      bp_odd_q    <= '0;
      out_q       <= '0;
    end else begin
      hb_q       <= {hb_q[HbPad-2:0], hb_d};
      bp_fresh_q <= bp_step;
      // the branches lag five steps, so the sign belongs to q - 5
      if (bp_step) begin
        bp_negate_q <= !select_phase_q[1];
      end
      if (bp_fresh_q) begin
        bp_odd_q <= scale(bp_odd);
      end
      out_q <= (stage2_i == FiltBp) ? bp_d : hb_q[HbPad-1];
    end
  end

  assign data_o = out_q;

  `IW_ASSERT(ClearedWhileIdle, !run_i |=> (out_q == '0 && select_q == '0))

endmodule
