module iw_sync_loops
  import iw_pkg::*;
  import iw_sync_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  carrier_cfg_t [NumCarriers-1:0]              cfg_i,
    input  epoch_t       [NumCarriers-1:0]              epoch_i,
    input  logic         [NumCarriers-1:0]              clear_i,
    input  logic         [NumCarriers-1:0]              track_i,
    input  track_meas_t                                 meas_i,
    input  period_evt_t                                 period_i,
    input  logic                                        ref_start_i,
    input  carrier_t                                    ref_carrier_i,
    output step_t        [NumCarriers-1:0]              step_o,
    output loop_t        [NumCarriers-1:0]              freq_o,
    output logic         [NumCarriers-1:0][WinOffW-1:0] win_frac_o,
    output logic         [NumCarriers-1:0][       15:0] rate_o,
    output logic         [NumCarriers-1:0]              uncorrected_o
);

  `include "iw_assert.svh"

  localparam int unsigned ShiftOff = 15;
  localparam int unsigned PhaseGain = 6;
  localparam int unsigned DelayScale = LoopFracW - WinOffFracW;
  localparam loop_t Half = loop_t'(2 ** (LoopFracW - 1));
  localparam logic signed [WinOffW-1:0] RefLead = WinOffW'(16 * 2 ** WinOffFracW);
  localparam loop_t DetectLead = loop_t'(16 * 2 ** LoopFracW);

  // kept out of a ?: with an unsigned '0, which would make the shift logical
  function automatic loop_t shift_path(loop_t value, logic [3:0] shift);
    loop_t result;
    if (shift == 4'(ShiftOff)) begin
      result = '0;
    end else begin
      result = value >>> shift;
    end
    return result;
  endfunction

  loop_t tau_q[NumCarriers], rho_q[NumCarriers], integ_q[NumCarriers], freq_q[NumCarriers];
  loop_t tau_ref_q[NumCarriers], jump_q[NumCarriers];
  logic [NumCarriers-1:0] first_ref_q, settle_q;
  track_meas_t meas_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_q <= '0;
    end else begin
      meas_q <= meas_i;
    end
  end

  // measurement terms
  logic meas_live;
  carrier_t mc;
  loop_t phase_err, delay_err, ref_err;

  assign mc = meas_q.carrier;
  assign meas_live = meas_q.valid && track_i[mc] && (meas_q.epoch == epoch_i[mc]);
  assign phase_err = loop_t'(meas_q.phase_inc) <<< PhaseGain;
  // iw_chest reports delays as phase slopes, so a later signal reads negative
  assign delay_err = -(loop_t'($signed(meas_q.delay)) <<< DelayScale);
  assign ref_err = ((-loop_t'($signed(
      meas_q.delay
  )) - loop_t'(RefLead)) <<< DelayScale) - tau_ref_q[mc];

  // The variable shifts of a measurement take their own clock before the loop update. A restart
  // that falls between the two clocks clears the carrier one clock after the update, so the epoch
  // is not compared again.
  logic term_valid_q;
  carrier_t term_carrier_q;
  logic term_ref_q;
  loop_t tau_term_q, rho_term_q, integ_term_q, prop_term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
      term_carrier_q <= '0;
      term_ref_q <= 1'b0;
    end else begin
      term_valid_q <= meas_live && !clear_i[mc];
      term_carrier_q <= mc;
      term_ref_q <= meas_q.from_ref;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meas_q.from_ref) begin
      tau_term_q <= ref_err;
    end else begin
      tau_term_q <= shift_path(delay_err, cfg_i[mc].time_kp_shift);
    end
    rho_term_q   <= shift_path(delay_err, cfg_i[mc].time_ki_shift);
    integ_term_q <= shift_path(phase_err, cfg_i[mc].freq_ki_shift);
    prop_term_q  <= shift_path(phase_err, cfg_i[mc].freq_kp_shift);
  end

  // window steps, one clock after the period start
  logic step_valid_q;
  carrier_t step_carrier_q;
  loop_t step_term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_carrier_q <= '0;
      step_term_q <= '0;
    end else begin
      step_valid_q <= period_i.valid && !clear_i[period_i.carrier];
      step_carrier_q <= period_i.carrier;
      step_term_q <= rho_q[period_i.carrier] - (loop_t'(period_i.step) <<< LoopFracW);
    end
  end

  // loop update, the clear of a carrier wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCarriers; c++) begin
        tau_q[c]     <= '0;
        rho_q[c]     <= '0;
        integ_q[c]   <= '0;
        freq_q[c]    <= '0;
        tau_ref_q[c] <= '0;
        jump_q[c]    <= '0;
      end
      first_ref_q <= '0;
      settle_q <= '0;
    end else begin
      for (int c = 0; c < NumCarriers; c++) begin
        loop_t step_add;
        loop_t meas_add;
        step_add = '0;
        meas_add = '0;
        if (step_valid_q && (step_carrier_q == carrier_t'(c))) begin
          step_add = step_term_q;
        end
        if (term_valid_q && (term_carrier_q == carrier_t'(c))) begin
          meas_add = tau_term_q;
          if (term_ref_q) begin
            jump_q[c] <= jump_q[c] + tau_term_q;
            first_ref_q[c] <= 1'b0;
          end else begin
            rho_q[c]   <= rho_q[c] + rho_term_q;
            integ_q[c] <= integ_q[c] + integ_term_q;
            freq_q[c]  <= integ_q[c] + integ_term_q + prop_term_q;
          end
        end
        tau_q[c] <= tau_q[c] + step_add + meas_add;
        if (ref_start_i && (ref_carrier_i == carrier_t'(c))) begin
          tau_ref_q[c] <= tau_q[c];
        end

        // The framer places the first R after a detection 24 samples earlier than its estimate.
        // Sixteen of them are entered as a known correction here, so the first data symbol is
        // stepped near its place before R's own measurement arrives. The other eight keep it clear
        // of the next symbol when the detection is late.
        if (ref_start_i && (ref_carrier_i == carrier_t'(c)) && !track_i[c]) begin
          tau_q[c] <= tau_q[c] + step_add + meas_add + DetectLead;
          jump_q[c] <= jump_q[c] + DetectLead;
          tau_ref_q[c] <= tau_q[c] + DetectLead;
          first_ref_q[c] <= 1'b1;
        end

        // The correction of the first R after a detection is stepped out in the next period whatever
        // its size. It often lies near the coarse threshold, where a fraction of a sample would
        // otherwise choose between one step and eleven slips.
        if (term_valid_q && (term_carrier_q == carrier_t'(c)) && term_ref_q && first_ref_q[c]) begin
          settle_q[c] <= 1'b1;
        end else if (period_i.valid && (period_i.carrier == carrier_t'(c))) begin
          settle_q[c] <= 1'b0;
        end

        if (clear_i[c]) begin
          tau_q[c]       <= '0;
          rho_q[c]       <= '0;
          integ_q[c]     <= '0;
          freq_q[c]      <= '0;
          tau_ref_q[c]   <= '0;
          jump_q[c]      <= '0;
          first_ref_q[c] <= 1'b0;
          settle_q[c]    <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      loop_t predicted;
      loop_t rate;
      loop_t whole;
      predicted = tau_q[c] + rho_q[c];
      whole = (predicted + Half) >>> LoopFracW;

      // single slips follow the drift, and a large error or the first R's correction is stepped out
      // at once
      if (predicted >= Half) begin
        if (whole >= loop_t'(StepMax)) begin
          step_o[c] = step_t'(StepMax);
        end else if (whole >= loop_t'(StepCoarse) || settle_q[c]) begin
          step_o[c] = step_t'(whole);
        end else begin
          step_o[c] = step_t'(1);
        end
      end else if (predicted < -Half) begin
        if (whole <= -loop_t'(StepMax)) begin
          step_o[c] = -step_t'(StepMax);
        end else if (whole <= -loop_t'(StepCoarse) || settle_q[c]) begin
          step_o[c] = step_t'(whole);
        end else begin
          step_o[c] = -step_t'(1);
        end
      end else begin
        step_o[c] = '0;
      end
      freq_o[c] = freq_q[c];
      // corrections from R move the window only through slips
      win_frac_o[c] = WinOffW'((tau_q[c] - jump_q[c]) >>> DelayScale);
      rate = rho_q[c] >>> (LoopFracW - 16);
      if (rate > loop_t'(2 ** 15 - 1)) begin
        rate_o[c] = 16'h7fff;
      end else if (rate < -loop_t'(2 ** 15)) begin
        rate_o[c] = 16'h8000;
      end else begin
        rate_o[c] = 16'(rate);
      end
    end
  end

  // the first r's correction is not entered yet, so a period that starts now keeps its error
  assign uncorrected_o = first_ref_q;

  `IW_ASSERT(
      step_bounded_a,
      !period_i.valid || ((period_i.step <= step_t'(StepMax)) && (period_i.step >= -step_t'(StepMax))))

endmodule
