`timescale 1ns / 10ps

module iw_gate_sync_tb;
  import iw_pkg::*;

  mux_sample_t sample = '0;
  carrier_cfg_t [NumCarriers-1:0] cfg = '0;
  fe_plan_t [NumCarriers-1:0] plan = '0;
  logic [NumCarriers-1:0] restart = '0;
  epoch_t [NumCarriers-1:0] epoch = '0;
  bin_t bin = '0;
  track_meas_t meas = '0;

  sym_sample_t sym;
  bin_shift_t [NumCarriers-1:0] bin_shift;
  rsearch_t rsearch;
  sync_status_t [NumCarriers-1:0] status;
  logic [NumCarriers-1:0] frame_detected;
  logic [NumCarriers-1:0] rsearch_fail;
  logic [NumCarriers-1:0] lock_loss;
  logic [NumCarriers-1:0] slip;
  logic [NumCarriers-1:0] data_start;
  logic [NumCarriers-1:0] restart_req;

  logic [$bits(
{sym, bin_shift, rsearch, status, frame_detected, rsearch_fail, lock_loss, slip,
                data_start, restart_req}
)-1:0] sum = '0;

  `include "iw_gate_x.svh"

iw_sync dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .sample_i        (sample),
      .cfg_i           (cfg),
      .plan_i          (plan),
      .restart_i       (restart),
      .epoch_i         (epoch),
      .bin_i           (bin),
      .meas_i          (meas),
      .sym_o           (sym),
      .bin_shift_o     (bin_shift),
      .rsearch_o       (rsearch),
      .status_o        (status),
      .frame_detected_o(frame_detected),
      .rsearch_fail_o  (rsearch_fail),
      .lock_loss_o     (lock_loss),
      .slip_o          (slip),
      .data_start_o    (data_start),
      .restart_req_o   (restart_req)
  );

  // Control outputs. The tags of sym_o and the fields of rsearch_o are checked with their valid,
  // and the samples of sym_o are data.
  task automatic check_controls(input int unsigned clock);
    check("sym_o.valid", $isunknown(sym.valid), clock);
    check("sym_o.tag", sym.valid === 1'b1 && $isunknown(sym.tag), clock);
    check("bin_shift_o", $isunknown(bin_shift), clock);
    check("rsearch_o.valid", $isunknown(rsearch.valid), clock);
    check("rsearch_o", rsearch.valid === 1'b1 && $isunknown(rsearch), clock);
    check("status_o", $isunknown(status), clock);
    check("frame_detected_o", $isunknown(frame_detected), clock);
    check("rsearch_fail_o", $isunknown(rsearch_fail), clock);
    check("lock_loss_o", $isunknown(lock_loss), clock);
    check("slip_o", $isunknown(slip), clock);
    check("data_start_o", $isunknown(data_start), clock);
    check("restart_req_o", $isunknown(restart_req), clock);
  endtask

  task automatic fold_outputs();
    sum = {sum[$high(
        sum
    )-1:0], sum[$high(
        sum
    )]} ^ {sym, bin_shift, rsearch, status, frame_detected, rsearch_fail, lock_loss, slip,
           data_start, restart_req};
  endtask

  // samples only; the carriers stay disabled as at reset
  task automatic drive_random();
    sample.valid = 1'($urandom);
    sample.carrier = carrier_t'($urandom);
    sample.data = $urandom;
  endtask

  initial run("gate-x-sync");
endmodule
