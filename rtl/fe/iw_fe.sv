module iw_fe
  import iw_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic [AdcLanes-1:0][AdcW-1:0]        adc_data_i,
  input  carrier_cfg_t [NumCarriers-1:0]       cfg_i,
  input  logic [NumCarriers-1:0]               restart_i,
  output logic [NumCarriers-1:0]               valid_o,
  output logic [NumCarriers-1:0][FeW-1:0]      data_o,
  output fe_plan_t [NumCarriers-1:0]           plan_o
);

`include "iw_assert.svh"

  assign valid_o = '0;
  assign data_o  = '0;
  assign plan_o  = '0;

endmodule
