module tb_um_fe;

  import iw_pkg::*;

  localparam int unsigned ResetClocks = 5;

  logic clk;
  logic rst_n;
  logic [AdcLanes-1:0][AdcW-1:0] adc_data;
  carrier_cfg_t [NumCarriers-1:0] cfg;
  logic [NumCarriers-1:0] restart;
  logic [NumCarriers-1:0] valid;
  logic [NumCarriers-1:0][FeW-1:0] data;
  fe_plan_t [NumCarriers-1:0] plan;

  int stim_fd;
  int out_fd;
  int cycles;
  int clocks;
  int max_cycles;
  string stim_path;
  string out_path;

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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // watchdog
  initial clocks = 0;
  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > max_cycles + ResetClocks + 2) begin
      $fatal(1, "watchdog: stimulus did not end after %0d clocks", clocks);
    end
  end

  // one hex line per clock: four adc lanes, restart, then per carrier enable and center frequency
  task automatic drive_line(output bit done);
    logic [31:0] lane[AdcLanes];
    logic [31:0] restart_bits;
    logic [31:0] enable;
    logic [31:0] center;
    int fields;
    fields = $fscanf(stim_fd, "%h %h %h %h %h", lane[0], lane[1], lane[2], lane[3], restart_bits);
    if (fields != 5) begin
      done = 1'b1;
      return;
    end
    for (int k = 0; k < AdcLanes; k++) begin
      adc_data[k] = lane[k][AdcW-1:0];
    end
    restart = restart_bits[NumCarriers-1:0];
    for (int c = 0; c < NumCarriers; c++) begin
      fields = $fscanf(stim_fd, "%h %h", enable, center);
      if (fields != 2) begin
        $fatal(1, "stimulus line %0d unreadable", cycles);
      end
      cfg[c] = '0;
      cfg[c].enable = enable[0];
      cfg[c].center_freq = center;
    end
    done = 1'b0;
  endtask

  task automatic dump_line();
    $fwrite(out_fd, "%0d", valid);
    for (int c = 0; c < NumCarriers; c++) begin
      $fwrite(out_fd, " %h %0d %0d %0d %0d %0d %h", data[c], plan[c].ok, plan[c].error,
              plan[c].stage1, plan[c].stage2, plan[c].invert, plan[c].nco_word);
    end
    $fwrite(out_fd, "\n");
  endtask

  initial begin
    bit done;
    cycles = 0;
    max_cycles = 0;
    if (!$value$plusargs(
            "stim=%s", stim_path
        ) || !$value$plusargs(
            "out=%s", out_path
        ) || !$value$plusargs(
            "cycles=%d", max_cycles
        )) begin
      $fatal(1, "usage: +stim=<file> +out=<file> +cycles=<n>");
    end
    // diagnosis runs only, after a run with the checks on has failed
    if ($test$plusargs("assertoff")) begin
      $assertoff(0, dut);
    end
    stim_fd = $fopen(stim_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (stim_fd == 0 || out_fd == 0) begin
      $fatal(1, "cannot open %s or %s", stim_path, out_path);
    end

    rst_n    = 1'b0;
    adc_data = '0;
    cfg      = '0;
    restart  = '0;
    repeat (ResetClocks) @(posedge clk);

    // inputs change at the falling edge, so the line written first is the output of cycle 0
    @(negedge clk);
    rst_n = 1'b1;
    forever begin
      dump_line();
      drive_line(done);
      if (done) begin
        break;
      end
      cycles++;
      @(negedge clk);
    end
    $fclose(out_fd);
    $display("tb_um_fe: %0d cycles", cycles);
    $finish;
  end

endmodule
