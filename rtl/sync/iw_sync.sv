module iw_sync
  import iw_pkg::*;
  import iw_sync_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  mux_sample_t                    sample_i,
    input  carrier_cfg_t [NumCarriers-1:0] cfg_i,
    input  fe_plan_t     [NumCarriers-1:0] plan_i,
    input  logic         [NumCarriers-1:0] restart_i,
    input  epoch_t       [NumCarriers-1:0] epoch_i,
    input  bin_t                           bin_i,
    input  track_meas_t                    meas_i,
    output sym_sample_t                    sym_o,
    output bin_shift_t   [NumCarriers-1:0] bin_shift_o,
    output rsearch_t                       rsearch_o,
    output sync_status_t [NumCarriers-1:0] status_o,
    output logic         [NumCarriers-1:0] frame_detected_o,
    output logic         [NumCarriers-1:0] rsearch_fail_o,
    output logic         [NumCarriers-1:0] lock_loss_o,
    output logic         [NumCarriers-1:0] slip_o,
    output logic         [NumCarriers-1:0] data_start_o,
    output logic         [NumCarriers-1:0] restart_req_o
);

  `include "iw_assert.svh"

  logic [NumCarriers-1:0][15:0] threshold;
  corr_row_t corr_row;
  derot_row_t derot_row;
  logic vec_req;
  carrier_t vec_carrier;
  run_acc_t vec_re, vec_im;
  logic theta_valid;
  carrier_t theta_carrier;
  logic signed [ThetaW-1:0] theta;
  rsearch_t search_result;
  step_t [NumCarriers-1:0] step;
  logic [NumCarriers-1:0] loop_clear, loop_track;
  loop_t [NumCarriers-1:0] freq;
  logic [NumCarriers-1:0][WinOffW-1:0] win_frac;
  logic [NumCarriers-1:0][15:0] rate;
  logic [NumCarriers-1:0] uncorrected;
  period_evt_t period;
  logic ref_start;
  carrier_t ref_carrier;
  logic [NumCarriers-1:0] restart_q;

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      threshold[c] = cfg_i[c].det_threshold;
    end
  end

  // The restart pulse is registered before it fans out to the state of its carrier, and only the
  // correlator's sample counters take it unregistered. Items of the old epoch are already dropped by
  // the epoch compare in the restart clock, so clearing one clock later changes no output item.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= '0;
    end else begin
      restart_q <= restart_i;
    end
  end

  // correlator and delay lines
  iw_sync_corr u_corr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .sample_i   (sample_i),
      .restart_i  (restart_i),
      .epoch_i    (epoch_i),
      .threshold_i(threshold),
      .row_o      (corr_row)
  );

  // fractional offset
  iw_sync_vector u_vector (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (restart_q),
      .req_valid_i   (vec_req),
      .req_carrier_i (vec_carrier),
      .req_re_i      (vec_re),
      .req_im_i      (vec_im),
      .done_o        (theta_valid),
      .done_carrier_o(theta_carrier),
      .theta_o       (theta)
  );

  // framing and carrier states
  iw_sync_framer u_framer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .row_i           (corr_row),
      .cfg_i           (cfg_i),
      .plan_i          (plan_i),
      .restart_i       (restart_q),
      .epoch_i         (epoch_i),
      .theta_valid_i   (theta_valid),
      .theta_carrier_i (theta_carrier),
      .theta_i         (theta),
      .search_i        (search_result),
      .step_i          (step),
      .freq_i          (freq),
      .win_frac_i      (win_frac),
      .rate_i          (rate),
      .uncorrected_i   (uncorrected),
      .derot_o         (derot_row),
      .vec_req_o       (vec_req),
      .vec_carrier_o   (vec_carrier),
      .vec_re_o        (vec_re),
      .vec_im_o        (vec_im),
      .loop_clear_o    (loop_clear),
      .loop_track_o    (loop_track),
      .period_o        (period),
      .ref_start_o     (ref_start),
      .ref_carrier_o   (ref_carrier),
      .rsearch_o       (rsearch_o),
      .bin_shift_o     (bin_shift_o),
      .status_o        (status_o),
      .frame_detected_o(frame_detected_o),
      .rsearch_fail_o  (rsearch_fail_o),
      .lock_loss_o     (lock_loss_o),
      .slip_o          (slip_o),
      .restart_req_o   (restart_req_o)
  );

  // derotation
  iw_sync_derot #(
      .PadStages(3)
  ) u_derot (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .row_i       (derot_row),
      .restart_i   (restart_i),
      .epoch_i     (epoch_i),
      .sym_o       (sym_o),
      .data_start_o(data_start_o)
  );

  // integer offset search
  iw_sync_rsearch u_rsearch (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .bin_i   (bin_i),
      .result_o(search_result)
  );

  // tracking loops
  iw_sync_loops u_loops (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .epoch_i      (epoch_i),
      .clear_i      (loop_clear),
      .track_i      (loop_track),
      .meas_i       (meas_i),
      .period_i     (period),
      .ref_start_i  (ref_start),
      .ref_carrier_i(ref_carrier),
      .step_o       (step),
      .freq_o       (freq),
      .win_frac_o   (win_frac),
      .rate_o       (rate),
      .uncorrected_o(uncorrected)
  );

  `IW_ASSERT(sym_in_slot_a,
             !sym_o.valid || !sample_i.valid || (sym_o.tag.carrier == sample_i.carrier))
  `IW_ASSERT(one_result_a, !rsearch_o.valid || !$past(rsearch_o.valid))

endmodule
