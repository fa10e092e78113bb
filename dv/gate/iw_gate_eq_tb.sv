`timescale 1ns / 10ps

module iw_gate_eq_tb;
  import iw_pkg::*;

  localparam int unsigned ResetClocks = 8;
  parameter int unsigned CheckClocks = 64;
  parameter int unsigned ActiveClocks = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  re_t re = '0;
  epoch_t [NumCarriers-1:0] epoch = '0;
  logic tready = 1'b1;

  logic tvalid;
  logic [AxisDataW-1:0] tdata;
  logic [AxisUserW-1:0] tuser;
  logic tlast;
  logic [NumCarriers-1:0] admit;
  logic [NumCarriers-1:0] drop;
  logic [NumCarriers-1:0] delivered;

  logic [$bits({tvalid, tdata, tuser, tlast, admit, drop, delivered})-1:0] sum = '0;

  always #6.51 clk = ~clk;

  iw_eq dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .re_i           (re),
      .epoch_i        (epoch),
      .gap_set_i      ('0),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .admit_o        (admit),
      .drop_o         (drop),
      .delivered_o    (delivered)
  );

  // control outputs; tdata and tuser are data, qualified by tvalid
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
      check("m_axis_tvalid_o", $isunknown(tvalid), clock);
      check("m_axis_tlast_o", $isunknown(tlast), clock);
      check("admit_o", $isunknown(admit), clock);
      check("drop_o", $isunknown(drop), clock);
      check("delivered_o", $isunknown(delivered), clock);
    end
    $display("MEASURED gate-x-eq unknown control outputs %0d over %0d clocks after reset", errors,
             CheckClocks);

    // Random resource elements and stalls, only to measure the simulation speed. The outputs are
    // folded into a sum that is printed, so that no simulator drops the logic as unused.
    for (int unsigned clock = 0; clock < ActiveClocks; clock++) begin
      @(negedge clk);
      sum = {sum[$high(sum)-1:0], sum[$high(sum)]} ^
          {tvalid, tdata, tuser, tlast, admit, drop, delivered};
      re = {($bits(re_t) + 31) / 32{$urandom}};
      tready = 1'($urandom);
    end
    if (ActiveClocks > 0) $display("output sum %h after %0d active clocks", sum, ActiveClocks);
    if (errors == 0) $display("RESULT tb PASS");
    else $display("RESULT tb FAIL");
    $finish;
  end
endmodule
