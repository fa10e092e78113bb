module iw_csr
  import iw_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic [ApbAddrW-1:0]                  paddr_i,
  input  logic                                 psel_i,
  input  logic                                 penable_i,
  input  logic                                 pwrite_i,
  input  logic [ApbDataW-1:0]                  pwdata_i,
  input  logic [ApbDataW/8-1:0]                pstrb_i,
  input  logic [2:0]                           pprot_i,
  output logic [ApbDataW-1:0]                  prdata_o,
  output logic                                 pready_o,
  output logic                                 pslverr_o,
  output carrier_cfg_t [NumCarriers-1:0]       cfg_o,
  output logic [NumCarriers-1:0]               restart_o,
  output epoch_t [NumCarriers-1:0]             epoch_o,
  input  fe_plan_t [NumCarriers-1:0]           plan_i,
  input  sync_status_t [NumCarriers-1:0]       sync_status_i,
  input  logic [NumCarriers-1:0][NoiseW-1:0]   noise_var_i,
  input  logic [QueueLevelW-1:0]               job_queue_max_i,
  input  carrier_evt_t [NumCarriers-1:0]       events_i,
  output logic [NumCarriers-1:0]               gap_set_o,
  output logic                                 irq_o
);

`include "iw_assert.svh"

  assign prdata_o  = '0;
  assign pready_o  = 1'b0;
  assign pslverr_o = 1'b0;
  assign cfg_o     = '0;
  assign restart_o = '0;
  assign epoch_o   = '0;
  assign gap_set_o = '0;
  assign irq_o     = 1'b0;

endmodule
