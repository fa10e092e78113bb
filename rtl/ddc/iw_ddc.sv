module iw_ddc
  import iw_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic [NumCarriers-1:0]               valid_i,
  input  logic [NumCarriers-1:0][FeW-1:0]      data_i,
  input  fe_plan_t [NumCarriers-1:0]           plan_i,
  input  logic [NumCarriers-1:0]               restart_i,
  output mux_sample_t                          sample_o
);

`include "iw_assert.svh"

  assign sample_o = '0;

endmodule
