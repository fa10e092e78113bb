// Included in each gate-level testbench after its signals and their sum. The testbench defines
// check_controls(clock), fold_outputs() and drive_random() for its own ports.

  localparam int unsigned ResetClocks = 8;
  parameter int unsigned CheckClocks = 64;
  parameter int unsigned ActiveClocks = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;

  always #6.51 clk = ~clk;

  task automatic check(input string name, input logic unknown, input int unsigned clock);
    if (unknown) begin
      if (errors < 20) $display("ERROR %s unknown %0d clocks after reset release", name, clock);
      errors++;
    end
  endtask

  // reset from X, then the control outputs on every clock after release
  task automatic run(input string name);
    repeat (ResetClocks) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int unsigned clock = 0; clock < CheckClocks; clock++) begin
      @(negedge clk);
      check_controls(clock);
    end
    $display("MEASURED %s unknown control outputs %0d over %0d clocks after reset", name, errors,
             CheckClocks);

    // Random inputs, only to measure the simulation speed. The outputs are folded into a sum that
    // is printed, so that no simulator drops the logic as unused.
    for (int unsigned clock = 0; clock < ActiveClocks; clock++) begin
      @(negedge clk);
      fold_outputs();
      drive_random();
    end
    if (ActiveClocks > 0) $display("output sum %h after %0d active clocks", sum, ActiveClocks);
    if (errors == 0) $display("RESULT tb PASS");
    else $display("RESULT tb FAIL");
    $finish;
  endtask
