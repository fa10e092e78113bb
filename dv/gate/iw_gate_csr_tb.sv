`timescale 1ns / 10ps

module iw_gate_csr_tb;
  import iw_pkg::*;

  logic [ApbAddrW-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbDataW-1:0] pwdata = '0;
  fe_plan_t [NumCarriers-1:0] plan = '0;
  sync_status_t [NumCarriers-1:0] sync_status = '0;
  logic [NumCarriers-1:0][NoiseW-1:0] noise_var = '0;
  logic [QueueLevelW-1:0] job_queue_max = '0;
  carrier_evt_t [NumCarriers-1:0] events = '0;

  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  carrier_cfg_t [NumCarriers-1:0] cfg;
  logic [NumCarriers-1:0] restart;
  epoch_t [NumCarriers-1:0] epoch;
  logic [NumCarriers-1:0] gap_set;
  logic irq;

  logic [$bits({prdata, pready, pslverr, cfg, restart, epoch, gap_set, irq})-1:0] sum = '0;

  `include "iw_gate_x.svh"

  iw_csr dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        ('1),
      .pprot_i        ('0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .cfg_o          (cfg),
      .restart_o      (restart),
      .epoch_o        (epoch),
      .plan_i         (plan),
      .sync_status_i  (sync_status),
      .noise_var_i    (noise_var),
      .job_queue_max_i(job_queue_max),
      .events_i       (events),
      .gap_set_o      (gap_set),
      .irq_o          (irq)
  );

  // control outputs; prdata_o is data, qualified by pready_o during a transfer
  task automatic check_controls(input int unsigned clock);
    check("pready_o", $isunknown(pready), clock);
    check("pslverr_o", $isunknown(pslverr), clock);
    check("cfg_o", $isunknown(cfg), clock);
    check("restart_o", $isunknown(restart), clock);
    check("epoch_o", $isunknown(epoch), clock);
    check("gap_set_o", $isunknown(gap_set), clock);
    check("irq_o", $isunknown(irq), clock);
  endtask

  task automatic fold_outputs();
    sum = {sum[$high(sum)-1:0], sum[$high(sum)]} ^
        {prdata, pready, pslverr, cfg, restart, epoch, gap_set, irq};
  endtask

  // bus and status traffic
  task automatic drive_random();
    paddr = ApbAddrW'($urandom);
    psel = 1'($urandom);
    penable = psel && 1'($urandom);
    pwrite = 1'($urandom);
    pwdata = $urandom;
    plan = {NumCarriers{$urandom}};
    sync_status = {NumCarriers{$urandom}};
    noise_var = {NumCarriers{$urandom}};
    events = {NumCarriers{$urandom}};
  endtask

  initial run("gate-x-csr");
endmodule
