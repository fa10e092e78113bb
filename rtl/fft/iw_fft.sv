module iw_fft
  import iw_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  sym_sample_t                          sym_i,
  input  bin_shift_t [NumCarriers-1:0]         bin_shift_i,
  input  logic [NumCarriers-1:0]               restart_i,
  input  epoch_t [NumCarriers-1:0]             epoch_i,
  output bin_t                                 bin_o,
  output logic [NumCarriers-1:0]               drop_o,
  output logic [NumCarriers-1:0]               drop_data_o
);

`include "iw_assert.svh"

  assign bin_o  = '0;
  assign drop_o = '0;
  assign drop_data_o = '0;

endmodule
