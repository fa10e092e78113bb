module iw_chest
  import iw_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  bin_t                                 bin_i,
  input  rsearch_t                             rsearch_i,
  input  carrier_cfg_t [NumCarriers-1:0]       cfg_i,
  input  logic [NumCarriers-1:0]               restart_i,
  input  epoch_t [NumCarriers-1:0]             epoch_i,
  output track_meas_t                          meas_o,
  output re_t                                  re_o,
  output logic [NumCarriers-1:0][NoiseW-1:0]   noise_var_o,
  output logic [QueueLevelW-1:0]               job_queue_max_o
);

`include "iw_assert.svh"

  assign meas_o          = '0;
  assign re_o            = '0;
  assign noise_var_o     = '0;
  assign job_queue_max_o = '0;

endmodule
