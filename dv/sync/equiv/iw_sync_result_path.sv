// integer offset search feeding the framer, as in iw_sync, with the row carrier taken from
// the slot counter of the multiplexed stream
module iw_sync_result_path
  import iw_pkg::*;
  import iw_sync_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  carrier_t                                    slot_phase_i,
    input  corr_row_t                                   row_i,
    input  bin_t                                        bin_i,
    input  carrier_cfg_t [NumCarriers-1:0]              cfg_i,
    input  fe_plan_t     [NumCarriers-1:0]              plan_i,
    input  logic         [NumCarriers-1:0]              restart_i,
    input  epoch_t       [NumCarriers-1:0]              epoch_i,
    input  logic                                        theta_valid_i,
    input  carrier_t                                    theta_carrier_i,
    input  logic signed  [     ThetaW-1:0]              theta_i,
    input  step_t        [NumCarriers-1:0]              step_i,
    input  loop_t        [NumCarriers-1:0]              freq_i,
    input  logic         [NumCarriers-1:0][WinOffW-1:0] win_frac_i,
    input  logic         [NumCarriers-1:0][       15:0] rate_i,
    output derot_row_t                                  derot_o,
    output logic                                        vec_req_o,
    output carrier_t                                    vec_carrier_o,
    output run_acc_t                                    vec_re_o,
    output run_acc_t                                    vec_im_o,
    output logic         [NumCarriers-1:0]              loop_clear_o,
    output logic         [NumCarriers-1:0]              loop_track_o,
    output period_evt_t                                 period_o,
    output logic                                        ref_start_o,
    output carrier_t                                    ref_carrier_o,
    output rsearch_t                                    rsearch_o,
    output bin_shift_t   [NumCarriers-1:0]              bin_shift_o,
    output sync_status_t [NumCarriers-1:0]              status_o,
    output logic         [NumCarriers-1:0]              frame_detected_o,
    output logic         [NumCarriers-1:0]              rsearch_fail_o,
    output logic         [NumCarriers-1:0]              lock_loss_o,
    output logic         [NumCarriers-1:0]              slip_o,
    output logic         [NumCarriers-1:0]              restart_req_o
);

  // slot c carries carrier c, at any phase against reset
  carrier_t slot_q;
  corr_row_t row;
  rsearch_t search_result;
  sync_status_t [NumCarriers-1:0] status;
  logic [NumCarriers-1:0] loop_track;

  always_ff @(posedge clk_i) begin
    slot_q <= rst_ni ? slot_q + 1'b1 : slot_phase_i;
  end

  always_comb begin
    row = row_i;
    row.carrier = slot_q;
  end

  // the carrier states leave through registers, so no output port is a name of the state itself
  always_ff @(posedge clk_i) begin
    status_o <= status;
    loop_track_o <= loop_track;
  end

  iw_sync_rsearch u_rsearch (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .bin_i   (bin_i),
      .result_o(search_result)
  );

  iw_sync_framer u_framer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .row_i           (row),
      .cfg_i           (cfg_i),
      .plan_i          (plan_i),
      .restart_i       (restart_i),
      .epoch_i         (epoch_i),
      .theta_valid_i   (theta_valid_i),
      .theta_carrier_i (theta_carrier_i),
      .theta_i         (theta_i),
      .search_i        (search_result),
      .step_i          (step_i),
      .freq_i          (freq_i),
      .win_frac_i      (win_frac_i),
      .rate_i          (rate_i),
      .derot_o         (derot_o),
      .vec_req_o       (vec_req_o),
      .vec_carrier_o   (vec_carrier_o),
      .vec_re_o        (vec_re_o),
      .vec_im_o        (vec_im_o),
      .loop_clear_o    (loop_clear_o),
      .loop_track_o    (loop_track),
      .period_o        (period_o),
      .ref_start_o     (ref_start_o),
      .ref_carrier_o   (ref_carrier_o),
      .rsearch_o       (rsearch_o),
      .bin_shift_o     (bin_shift_o),
      .status_o        (status),
      .frame_detected_o(frame_detected_o),
      .rsearch_fail_o  (rsearch_fail_o),
      .lock_loss_o     (lock_loss_o),
      .slip_o          (slip_o),
      .restart_req_o   (restart_req_o)
  );

endmodule
