`timescale 1ns / 10ps

module iw_gate_chest_tb;
  import iw_pkg::*;

  bin_t bin = '0;
  rsearch_t rsearch = '0;
  carrier_cfg_t [NumCarriers-1:0] cfg = '0;
  logic [NumCarriers-1:0] restart = '0;
  epoch_t [NumCarriers-1:0] epoch = '0;

  track_meas_t meas;
  re_t re;
  logic [NumCarriers-1:0][NoiseW-1:0] noise_var;
  logic [QueueLevelW-1:0] job_queue_max;

  logic [$bits({meas, re, noise_var, job_queue_max})-1:0] sum = '0;

  `include "iw_gate_x.svh"

iw_chest dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bin_i          (bin),
      .rsearch_i      (rsearch),
      .cfg_i          (cfg),
      .restart_i      (restart),
      .epoch_i        (epoch),
      .meas_o         (meas),
      .re_o           (re),
      .noise_var_o    (noise_var),
      .job_queue_max_o(job_queue_max)
  );

  // Control outputs. The fields of meas_o and the tag, v and pilot of re_o are checked with their
  // valid, and the values of re_o are data. noise_var_o and job_queue_max_o are read by the
  // registers.
  task automatic check_controls(input int unsigned clock);
    check("meas_o.valid", $isunknown(meas.valid), clock);
    check("meas_o", meas.valid === 1'b1 && $isunknown(meas), clock);
    check("re_o.valid", $isunknown(re.valid), clock);
    check("re_o.tag", re.valid === 1'b1 && $isunknown({re.tag, re.v, re.pilot}), clock);
    check("noise_var_o", $isunknown(noise_var), clock);
    check("job_queue_max_o", $isunknown(job_queue_max), clock);
  endtask

  task automatic fold_outputs();
    sum = {sum[$high(sum)-1:0], sum[$high(sum)]} ^ {meas, re, noise_var, job_queue_max};
  endtask

  // bins with random tags
  task automatic drive_random();
    bin = {($bits(bin_t) + 31) / 32{$urandom}};
  endtask

  initial run("gate-x-chest");
endmodule
