module iw_sync
  import iw_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  mux_sample_t                          sample_i,
  input  carrier_cfg_t [NumCarriers-1:0]       cfg_i,
  input  fe_plan_t [NumCarriers-1:0]           plan_i,
  input  logic [NumCarriers-1:0]               restart_i,
  input  epoch_t [NumCarriers-1:0]             epoch_i,
  input  bin_t                                 bin_i,
  input  track_meas_t                          meas_i,
  output sym_sample_t                          sym_o,
  output bin_shift_t [NumCarriers-1:0]         bin_shift_o,
  output rsearch_t                             rsearch_o,
  output sync_status_t [NumCarriers-1:0]       status_o,
  output logic [NumCarriers-1:0]               frame_detected_o,
  output logic [NumCarriers-1:0]               rsearch_fail_o,
  output logic [NumCarriers-1:0]               lock_loss_o,
  output logic [NumCarriers-1:0]               slip_o,
  output logic [NumCarriers-1:0]               data_start_o,
  output logic [NumCarriers-1:0]               restart_req_o
);

`include "iw_assert.svh"

  assign sym_o            = '0;
  assign bin_shift_o      = '0;
  assign rsearch_o        = '0;
  assign status_o         = '0;
  assign frame_detected_o = '0;
  assign rsearch_fail_o   = '0;
  assign lock_loss_o      = '0;
  assign slip_o           = '0;
  assign data_start_o     = '0;
  assign restart_req_o    = '0;

endmodule
