`timescale 1ns / 10ps

module iw_gate_fft_tb;
  import iw_pkg::*;

  sym_sample_t sym = '0;
  bin_shift_t [NumCarriers-1:0] bin_shift = '0;
  logic [NumCarriers-1:0] restart = '0;
  epoch_t [NumCarriers-1:0] epoch = '0;

  bin_t bin_out;
  logic [NumCarriers-1:0] drop;
  logic [NumCarriers-1:0] drop_data;

  logic [$bits({bin_out, drop, drop_data})-1:0] sum = '0;

  `include "iw_gate_x.svh"

iw_fft dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .sym_i      (sym),
      .bin_shift_i(bin_shift),
      .restart_i  (restart),
      .epoch_i    (epoch),
      .bin_o      (bin_out),
      .drop_o     (drop),
      .drop_data_o(drop_data)
  );

  // control outputs; the tag and v of bin_o are checked with its valid, the bins are data
  task automatic check_controls(input int unsigned clock);
    check("bin_o.valid", $isunknown(bin_out.valid), clock);
    check("bin_o.tag", bin_out.valid === 1'b1 && $isunknown({bin_out.tag, bin_out.v}), clock);
    check("drop_o", $isunknown(drop), clock);
    check("drop_data_o", $isunknown(drop_data), clock);
  endtask

  task automatic fold_outputs();
    sum = {sum[$high(sum)-1:0], sum[$high(sum)]} ^ {bin_out, drop, drop_data};
  endtask

  // framed samples with random tags
  task automatic drive_random();
    sym = {($bits(sym_sample_t) + 31) / 32{$urandom}};
  endtask

  initial run("gate-x-fft");
endmodule
