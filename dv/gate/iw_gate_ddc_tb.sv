`timescale 1ns / 10ps

module iw_gate_ddc_tb;
  import iw_pkg::*;

  logic [NumCarriers-1:0] valid = '0;
  logic [NumCarriers-1:0][FeW-1:0] data = '0;
  fe_plan_t [NumCarriers-1:0] plan = '0;
  logic [NumCarriers-1:0] restart = '0;

  mux_sample_t sample;

  logic [$bits(sample)-1:0] sum = '0;

  `include "iw_gate_x.svh"

iw_ddc dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid),
      .data_i  (data),
      .plan_i  (plan),
      .restart_i(restart),
      .sample_o(sample)
  );

  // control outputs; the carrier of sample_o is checked with its valid, the data is not
  task automatic check_controls(input int unsigned clock);
    check("sample_o.valid", $isunknown(sample.valid), clock);
    check("sample_o.carrier", sample.valid === 1'b1 && $isunknown(sample.carrier), clock);
  endtask

  task automatic fold_outputs();
    sum = {sum[$high(sum)-1:0], sum[$high(sum)]} ^ sample;
  endtask

  // front-end samples only, so that the plans stay those of reset
  task automatic drive_random();
    valid = NumCarriers'($urandom);
    data  = {NumCarriers{FeW'($urandom)}};
  endtask

  initial run("gate-x-ddc");
endmodule
