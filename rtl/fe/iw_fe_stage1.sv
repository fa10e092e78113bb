module iw_fe_stage1
  import iw_pkg::*;
  import iw_fe_coef_pkg::*;
#(
    parameter int unsigned DataW = 20,
    parameter int unsigned FracW = 6
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic [AdcLanes-1:0][ AdcW-1:0] adc_data_i,
    output logic [         1:0][DataW-1:0] lowpass_o,
    output logic [         1:0][DataW-1:0] highpass_o,
    output logic [         1:0][DataW-1:0] bandpass_o,
    output logic [         1:0]            phase_o
);

  `include "iw_assert.svh"

  localparam int unsigned SectionDelay = 4;
  localparam int unsigned BranchDelay = Sections * SectionDelay;
  localparam logic signed [DataW+1:0] MaxValue = (DataW + 2)'((64'sd1 <<< (DataW - 1)) - 1);
  localparam logic signed [DataW+1:0] MinValue = -(DataW + 2)'(64'sd1 <<< (DataW - 1));

  typedef logic [1:0][DataW-1:0] pair_t;

  function automatic logic [DataW-1:0] widen(logic [AdcW-1:0] sample);
    return DataW'(signed'(sample)) <<< FracW;
  endfunction

  // halve with rounding, then saturate
  function automatic logic [DataW-1:0] halve(logic signed [DataW+1:0] value);
    logic signed [DataW+1:0] rounded;
    rounded = (value + (DataW + 2)'(1)) >>> 1;
    if (rounded > MaxValue) begin
      return MaxValue[DataW-1:0];
    end else if (rounded < MinValue) begin
      return MinValue[DataW-1:0];
    end
    return rounded[DataW-1:0];
  endfunction

  // input registers and clock count
  logic [   AdcLanes-1:0][AdcW-1:0] adc_q;
  logic [            1:0][AdcW-1:0] late_q;
  logic [            1:0]           count_q;
  logic [            1:0]           adc_phase_q;
  logic [BranchDelay-1:0][     1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_q       <= '0;
      late_q      <= '0;
      count_q     <= '0;
      adc_phase_q <= '0;
      phase_q     <= '0;
    end else begin
      adc_q       <= adc_data_i;
      late_q      <= adc_q[3:2];
      count_q     <= count_q + 2'd1;
      adc_phase_q <= count_q;
      phase_q     <= {phase_q[BranchDelay-2:0], adc_phase_q};
    end
  end

  // halfband, even samples to branch 0 and odd samples to branch 1
  pair_t [1:0][Sections:0] hb_chain;
  pair_t [1:0]             hb_branch;

  assign hb_chain[0][0] = {widen(adc_q[2]), widen(adc_q[0])};
  assign hb_chain[1][0] = {widen(adc_q[1]), widen(late_q[1])};

  for (genvar branch = 0; branch < 2; branch++) begin : g_hb_branch
    for (genvar section = 0; section < Sections; section++) begin : g_section
      iw_fe_ap_lookahead #(
          .DataW    (DataW),
          .CoefFracW(CoefFracW),
          .Coef     (64'(HbCoef[branch][section])),
          .GuardW   (GuardW)
      ) u_section (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .data_i(hb_chain[branch][section]),
          .data_o(hb_chain[branch][section+1])
      );
    end
    assign hb_branch[branch] = hb_chain[branch][Sections];
  end

  // bandpass, lanes 0 and 1 of this clock and lanes 2 and 3 of the previous one
  logic [3:0][Sections:0][DataW-1:0] bp_chain;
  logic [3:0][ DataW-1:0]            bp_branch;

  assign bp_chain[0][0] = widen(adc_q[0]);
  assign bp_chain[1][0] = widen(adc_q[1]);
  assign bp_chain[2][0] = widen(late_q[0]);
  assign bp_chain[3][0] = widen(late_q[1]);

  for (genvar branch = 0; branch < 4; branch++) begin : g_bp_branch
    for (genvar section = 0; section < Sections; section++) begin : g_section
      logic [DataW-1:0] section_out;
      logic [DataW-1:0] section_q;
      logic [DataW-1:0] delay_q;

      iw_fe_ap_serial #(
          .DataW    (DataW),
          .CoefFracW(CoefFracW),
          .Coef     (64'(BpCoef[branch][section]))
      ) u_section (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .clear_i (1'b0),
          .enable_i(1'b1),
          .data_i  (bp_chain[branch][section]),
          .data_o  (section_out)
      );

      // Two registers after each serial section keep the next section's products off its loop
      // output and make the branch as long as a look-ahead branch.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          section_q <= '0;
          delay_q   <= '0;
        end else begin
          section_q <= section_out;
          delay_q   <= section_q;
        end
      end

      assign bp_chain[branch][section+1] = delay_q;
    end
    assign bp_branch[branch] = bp_chain[branch][Sections];
  end

  // combine
  pair_t       lowpass_d;
  pair_t       highpass_d;
  pair_t       bandpass_d;
  pair_t       lowpass_q;
  pair_t       highpass_q;
  pair_t       bandpass_q;
  logic  [1:0] out_phase_q;
  logic        negate;

  // mixing sequence 1, 0, -1, 0 folded into the sign of the quarter-rate pair
  assign negate = phase_q[BranchDelay-1][0];

  always_comb begin
    logic signed [DataW+1:0] even;
    logic signed [DataW+1:0] odd;
    for (int phase = 0; phase < 2; phase++) begin
      lowpass_d[phase] = halve((DataW + 2)'(signed'(hb_branch[0][phase])) +
                               (DataW + 2)'(signed'(hb_branch[1][phase])));
      highpass_d[phase] = halve((DataW + 2)'(signed'(hb_branch[0][phase])) -
                                (DataW + 2)'(signed'(hb_branch[1][phase])));
    end
    even = (DataW + 2)'(signed'(bp_branch[0])) - (DataW + 2)'(signed'(bp_branch[2]));
    odd  = (DataW + 2)'(signed'(bp_branch[1])) - (DataW + 2)'(signed'(bp_branch[3]));
    if (negate) begin
      even = -even;
      odd  = -odd;
    end
    bandpass_d[0] = halve(even);
    bandpass_d[1] = halve(odd);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lowpass_q   <= '0;
      highpass_q  <= '0;
      bandpass_q  <= '0;
      out_phase_q <= '0;
    end else begin
      lowpass_q   <= lowpass_d;
      highpass_q  <= highpass_d;
      bandpass_q  <= bandpass_d;
      out_phase_q <= phase_q[BranchDelay-1];
    end
  end

  assign lowpass_o  = lowpass_q;
  assign highpass_o = highpass_q;
  assign bandpass_o = bandpass_q;
  assign phase_o    = out_phase_q;

  `IW_ASSERT_KNOWN(OutputsKnown, {lowpass_q, highpass_q, bandpass_q, out_phase_q})

endmodule
