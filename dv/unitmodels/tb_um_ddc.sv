module tb_um_ddc;

  import iw_pkg::*;

  localparam int unsigned ResetClocks = 5;

  logic clk;
  logic rst_n;
  logic [NumCarriers-1:0] valid;
  logic [NumCarriers-1:0][FeW-1:0] data;
  fe_plan_t [NumCarriers-1:0] plan;
  logic [NumCarriers-1:0] restart;
  mux_sample_t sample;

  int stim_fd;
  int out_fd;
  int cycles;
  int clocks;
  int max_cycles;
  string stim_path;
  string out_path;

  iw_ddc dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (valid),
      .data_i   (data),
      .plan_i   (plan),
      .restart_i(restart),
      .sample_o (sample)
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

  // one hex line per clock: valid, restart, then per carrier data, ok, invert, word
  task automatic drive_line(output bit done);
    logic [31:0] valid_bits;
    logic [31:0] restart_bits;
    logic [31:0] value;
    logic [31:0] ok;
    logic [31:0] invert;
    logic [31:0] word;
    int fields;
    fields = $fscanf(stim_fd, "%h %h", valid_bits, restart_bits);
    if (fields != 2) begin
      done = 1'b1;
      return;
    end
    valid   = valid_bits[NumCarriers-1:0];
    restart = restart_bits[NumCarriers-1:0];
    for (int c = 0; c < NumCarriers; c++) begin
      fields = $fscanf(stim_fd, "%h %h %h %h", value, ok, invert, word);
      if (fields != 4) begin
        $fatal(1, "stimulus line %0d unreadable", cycles);
      end
      data[c] = value[FeW-1:0];
      plan[c] = '0;
      plan[c].ok = ok[0];
      plan[c].invert = invert[0];
      plan[c].nco_word = word;
    end
    done = 1'b0;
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
    stim_fd = $fopen(stim_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (stim_fd == 0 || out_fd == 0) begin
      $fatal(1, "cannot open %s or %s", stim_path, out_path);
    end

    rst_n   = 1'b0;
    valid   = '0;
    data    = '0;
    plan    = '0;
    restart = '0;
    repeat (ResetClocks) @(posedge clk);

    // inputs change at the falling edge, so the line written first is the output of cycle 0
    @(negedge clk);
    rst_n = 1'b1;
    forever begin
      $fwrite(out_fd, "%0d %0d %h %h\n", sample.valid, sample.carrier, sample.data.re,
              sample.data.im);
      drive_line(done);
      if (done) begin
        break;
      end
      cycles++;
      @(negedge clk);
    end
    $fclose(out_fd);
    $display("tb_um_ddc: %0d cycles", cycles);
    $finish;
  end

endmodule
