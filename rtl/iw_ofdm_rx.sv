module iw_ofdm_rx
  import iw_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [  AdcLanes-1:0][AdcW-1:0] adc_data_i,
    input  logic [  ApbAddrW-1:0]           paddr_i,
    input  logic                            psel_i,
    input  logic                            penable_i,
    input  logic                            pwrite_i,
    input  logic [  ApbDataW-1:0]           pwdata_i,
    input  logic [ApbDataW/8-1:0]           pstrb_i,
    input  logic [           2:0]           pprot_i,
    output logic [  ApbDataW-1:0]           prdata_o,
    output logic                            pready_o,
    output logic                            pslverr_o,
    output logic                            m_axis_tvalid_o,
    input  logic                            m_axis_tready_i,
    output logic [ AxisDataW-1:0]           m_axis_tdata_o,
    output logic [ AxisUserW-1:0]           m_axis_tuser_o,
    output logic                            m_axis_tlast_o,
    output logic                            irq_o
);

  logic rst_n;

  carrier_cfg_t [NumCarriers-1:0] cfg;
  logic [NumCarriers-1:0] restart;
  epoch_t [NumCarriers-1:0] epoch;

  logic [NumCarriers-1:0] fe_valid;
  logic [NumCarriers-1:0][FeW-1:0] fe_data;
  fe_plan_t [NumCarriers-1:0] plan;

  mux_sample_t ddc_sample;
  sym_sample_t sym_sample;
  bin_t fft_bin;
  bin_shift_t [NumCarriers-1:0] bin_shift;
  rsearch_t rsearch;
  track_meas_t track_meas;
  re_t chest_re;

  sync_status_t [NumCarriers-1:0] sync_status;
  logic [NumCarriers-1:0][NoiseW-1:0] noise_var;
  logic [QueueLevelW-1:0] job_queue_max;

  logic [NumCarriers-1:0] sync_frame_detected;
  logic [NumCarriers-1:0] sync_rsearch_fail;
  logic [NumCarriers-1:0] sync_lock_loss;
  logic [NumCarriers-1:0] sync_slip;
  logic [NumCarriers-1:0] sync_data_start;
  logic [NumCarriers-1:0] sync_restart_req;
  logic [NumCarriers-1:0] fft_drop;
  logic [NumCarriers-1:0] fft_drop_data;
  logic [NumCarriers-1:0] eq_admit;
  logic [NumCarriers-1:0] eq_drop;
  logic [NumCarriers-1:0] eq_delivered;
  logic [NumCarriers-1:0] gap_set;
  carrier_evt_t [NumCarriers-1:0] events;

  // reset release
  iw_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // front end
  iw_fe u_fe (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .adc_data_i(adc_data_i),
      .cfg_i     (cfg),
      .restart_i (restart),
      .valid_o   (fe_valid),
      .data_o    (fe_data),
      .plan_o    (plan)
  );

  iw_ddc u_ddc (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .valid_i  (fe_valid),
      .data_i   (fe_data),
      .plan_i   (plan),
      .restart_i(restart),
      .sample_o (ddc_sample)
  );

  // synchronization
  iw_sync u_sync (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .sample_i        (ddc_sample),
      .cfg_i           (cfg),
      .plan_i          (plan),
      .restart_i       (restart),
      .epoch_i         (epoch),
      .bin_i           (fft_bin),
      .meas_i          (track_meas),
      .sym_o           (sym_sample),
      .bin_shift_o     (bin_shift),
      .rsearch_o       (rsearch),
      .status_o        (sync_status),
      .frame_detected_o(sync_frame_detected),
      .rsearch_fail_o  (sync_rsearch_fail),
      .lock_loss_o     (sync_lock_loss),
      .slip_o          (sync_slip),
      .data_start_o    (sync_data_start),
      .restart_req_o   (sync_restart_req)
  );

  // shared transform
  iw_fft u_fft (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .sym_i      (sym_sample),
      .bin_shift_i(bin_shift),
      .restart_i  (restart),
      .epoch_i    (epoch),
      .bin_o      (fft_bin),
      .drop_o     (fft_drop),
      .drop_data_o(fft_drop_data)
  );

  // channel estimation
  iw_chest u_chest (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .bin_i          (fft_bin),
      .rsearch_i      (rsearch),
      .cfg_i          (cfg),
      .restart_i      (restart),
      .epoch_i        (epoch),
      .meas_o         (track_meas),
      .re_o           (chest_re),
      .noise_var_o    (noise_var),
      .job_queue_max_o(job_queue_max)
  );

  // equalizer and output
  iw_eq u_eq (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .re_i           (chest_re),
      .epoch_i        (epoch),
      .gap_set_i      (gap_set),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .admit_o        (eq_admit),
      .drop_o         (eq_drop),
      .delivered_o    (eq_delivered)
  );

  // event collection
  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      events[c].frame_detected = sync_frame_detected[c];
      events[c].rsearch_fail   = sync_rsearch_fail[c];
      events[c].lock_loss      = sync_lock_loss[c];
      events[c].slip           = sync_slip[c];
      events[c].data_start     = sync_data_start[c];
      events[c].restart_req    = sync_restart_req[c];
      events[c].fft_drop       = fft_drop[c];
      events[c].fft_drop_data  = fft_drop_data[c];
      events[c].out_admit      = eq_admit[c];
      events[c].out_drop       = eq_drop[c];
      events[c].delivered      = eq_delivered[c];
    end
  end

  // registers
  iw_csr u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .paddr_i        (paddr_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .cfg_o          (cfg),
      .restart_o      (restart),
      .epoch_o        (epoch),
      .plan_i         (plan),
      .sync_status_i  (sync_status),
      .noise_var_i    (noise_var),
      .job_queue_max_i(job_queue_max),
      .events_i       (events),
      .gap_set_o      (gap_set),
      .irq_o          (irq_o)
  );

endmodule
