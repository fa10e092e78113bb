module iw_eq
  import iw_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  re_t                                  re_i,
  input  epoch_t [NumCarriers-1:0]             epoch_i,
  input  logic [NumCarriers-1:0]               gap_set_i,
  output logic                                 m_axis_tvalid_o,
  input  logic                                 m_axis_tready_i,
  output logic [AxisDataW-1:0]                 m_axis_tdata_o,
  output logic [AxisUserW-1:0]                 m_axis_tuser_o,
  output logic                                 m_axis_tlast_o,
  output logic [NumCarriers-1:0]               admit_o,
  output logic [NumCarriers-1:0]               drop_o,
  output logic [NumCarriers-1:0]               delivered_o
);

`include "iw_assert.svh"

  assign m_axis_tvalid_o = 1'b0;
  assign m_axis_tdata_o  = '0;
  assign m_axis_tuser_o  = '0;
  assign m_axis_tlast_o  = 1'b0;
  assign admit_o         = '0;
  assign drop_o          = '0;
  assign delivered_o     = '0;

endmodule
