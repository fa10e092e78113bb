`timescale 1ns / 10ps

module iw_gate_csr_tb;
  import iw_pkg::*;

  localparam int unsigned ResetClocks = 8;
  localparam int unsigned CheckClocks = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  carrier_cfg_t [NumCarriers-1:0] cfg;
  logic [NumCarriers-1:0] restart;
  epoch_t [NumCarriers-1:0] epoch;
  logic [NumCarriers-1:0] gap_set;
  logic irq;

  always #6.51 clk = ~clk;

  // bus idle, status inputs at zero
  iw_csr dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .paddr_i        ('0),
      .psel_i         (1'b0),
      .penable_i      (1'b0),
      .pwrite_i       (1'b0),
      .pwdata_i       ('0),
      .pstrb_i        ('0),
      .pprot_i        ('0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .cfg_o          (cfg),
      .restart_o      (restart),
      .epoch_o        (epoch),
      .plan_i         ('0),
      .sync_status_i  ('0),
      .noise_var_i    ('0),
      .job_queue_max_i('0),
      .events_i       ('0),
      .gap_set_o      (gap_set),
      .irq_o          (irq)
  );

  // control outputs; prdata_o is data, qualified by pready_o during a transfer
  int unsigned errors = 0;

  task automatic check(input string name, input logic unknown, input int unsigned clock);
    if (unknown) begin
      if (errors < 20) $display("ERROR %s unknown %0d clocks after reset release", name, clock);
      errors++;
    end
  endtask

  initial begin
    repeat (ResetClocks) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int unsigned clock = 0; clock < CheckClocks; clock++) begin
      @(negedge clk);
      check("pready_o", $isunknown(pready), clock);
      check("pslverr_o", $isunknown(pslverr), clock);
      check("cfg_o", $isunknown(cfg), clock);
      check("restart_o", $isunknown(restart), clock);
      check("epoch_o", $isunknown(epoch), clock);
      check("gap_set_o", $isunknown(gap_set), clock);
      check("irq_o", $isunknown(irq), clock);
    end
    $display("MEASURED gate-x-csr unknown control outputs %0d over %0d clocks after reset", errors,
             CheckClocks);
    if (errors == 0) $display("RESULT tb PASS");
    else $display("RESULT tb FAIL");
    $finish;
  end
endmodule
