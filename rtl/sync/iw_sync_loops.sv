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
    output logic         [NumCarriers-1:0][       15:0] rate_o
);

  `include "iw_assert.svh"

  localparam int unsigned ShiftOff = 15;
  localparam int unsigned PhaseGain = 6;
  localparam int unsigned DelayScale = LoopFracW - WinOffFracW;
  localparam loop_t Half = loop_t'(2 ** (LoopFracW - 1));
  localparam logic signed [WinOffW-1:0] RefLead = WinOffW'(16 * 2 ** WinOffFracW);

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
  track_meas_t meas_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_q <= '0;
    end else begin
      meas_q <= meas_i;
    end
  end

  logic meas_live;
  carrier_t mc;
  loop_t phase_err, delay_err, ref_err;

  assign mc = meas_q.carrier;
  assign meas_live = meas_q.valid && track_i[mc] && (meas_q.epoch == epoch_i[mc]) && !clear_i[mc];
  assign phase_err = loop_t'(meas_q.phase_inc) <<< PhaseGain;
  // iw_chest reports delays as phase slopes, so a later signal reads negative
  assign delay_err = -(loop_t'($signed(meas_q.delay)) <<< DelayScale);
  assign ref_err = ((-loop_t'($signed(
      meas_q.delay
  )) - loop_t'(RefLead)) <<< DelayScale) - tau_ref_q[mc];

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
    end else begin
      for (int c = 0; c < NumCarriers; c++) begin
        loop_t tau_d;
        tau_d = tau_q[c];

        // period start first, then the measurement
        if (period_i.valid && (period_i.carrier == carrier_t'(c))) begin
          tau_d = tau_d + rho_q[c] - (loop_t'(period_i.step) <<< LoopFracW);
        end
        if (meas_live && (mc == carrier_t'(c))) begin
          if (meas_q.from_ref) begin
            tau_d = tau_d + ref_err;
            jump_q[c] <= jump_q[c] + ref_err;
          end else begin
            tau_d = tau_d + shift_path(delay_err, cfg_i[c].time_kp_shift);
            rho_q[c] <= rho_q[c] + shift_path(delay_err, cfg_i[c].time_ki_shift);
            integ_q[c] <= integ_q[c] + shift_path(phase_err, cfg_i[c].freq_ki_shift);
            freq_q[c] <= integ_q[c] + shift_path(
                phase_err, cfg_i[c].freq_ki_shift
            ) + shift_path(
                phase_err, cfg_i[c].freq_kp_shift
            );
          end
        end
        tau_q[c] <= tau_d;
        if (ref_start_i && (ref_carrier_i == carrier_t'(c))) begin
          tau_ref_q[c] <= tau_q[c];
        end
        if (clear_i[c]) begin
          tau_q[c]     <= '0;
          rho_q[c]     <= '0;
          integ_q[c]   <= '0;
          freq_q[c]    <= '0;
          tau_ref_q[c] <= '0;
          jump_q[c]    <= '0;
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

      // single slips follow the drift, and a large error after R is stepped out at once
      if (predicted >= Half) begin
        if (whole >= loop_t'(StepMax)) begin
          step_o[c] = step_t'(StepMax);
        end else if (whole >= loop_t'(StepCoarse)) begin
          step_o[c] = step_t'(whole);
        end else begin
          step_o[c] = step_t'(1);
        end
      end else if (predicted < -Half) begin
        if (whole <= -loop_t'(StepMax)) begin
          step_o[c] = -step_t'(StepMax);
        end else if (whole <= -loop_t'(StepCoarse)) begin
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

  `IW_ASSERT(
      step_bounded_a,
      !period_i.valid || ((period_i.step <= step_t'(StepMax)) && (period_i.step >= -step_t'(StepMax))))

endmodule
