`timescale 1ns / 10ps

module iw_gate_fe_tb;
  import iw_pkg::*;

  logic [AdcLanes-1:0][AdcW-1:0] adc_data = '0;
  carrier_cfg_t [NumCarriers-1:0] cfg = '0;
  logic [NumCarriers-1:0] restart = '0;

  logic [NumCarriers-1:0] valid;
  logic [NumCarriers-1:0][FeW-1:0] data;
  fe_plan_t [NumCarriers-1:0] plan;

  logic [$bits({valid, data, plan})-1:0] sum = '0;

  `include "iw_gate_x.svh"

  iw_fe dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .adc_data_i(adc_data),
      .cfg_i     (cfg),
      .restart_i (restart),
      .valid_o   (valid),
      .data_o    (data),
      .plan_o    (plan)
  );

  // control outputs; data_o is data, qualified by valid_o
  task automatic check_controls(input int unsigned clock);
    check("valid_o", $isunknown(valid), clock);
    check("plan_o", $isunknown(plan), clock);
  endtask

  task automatic fold_outputs();
    sum = {sum[$high(sum)-1:0], sum[$high(sum)]} ^ {valid, data, plan};
  endtask

  // samples only, so that the plans stay those of the reset configuration
  task automatic drive_random();
    adc_data = {AdcLanes{AdcW'($urandom)}};
  endtask

  initial run("gate-x-fe");
endmodule
