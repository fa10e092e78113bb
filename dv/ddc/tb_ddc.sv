module tb_ddc;

  import iw_pkg::*;

  localparam int unsigned MaxCycles = 200_000;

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
  int watchdog;
  string stim_path;
  string out_path;
  logic signed [SampleW-1:0] out_re;
  logic signed [SampleW-1:0] out_im;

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
  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > MaxCycles) begin
      $fatal(1, "watchdog: no end after %0d clocks", MaxCycles);
    end
  end

  // one stimulus line per clock: valid, restart, then per carrier data, ok, invert, word
  task automatic drive_line(output bit done);
    int valid_bits;
    int restart_bits;
    int fields;
    int value;
    int ok;
    int invert;
    int word;
    fields = $fscanf(stim_fd, "%d %d", valid_bits, restart_bits);
    if (fields != 2) begin
      done = 1'b1;
      return;
    end
    valid   = NumCarriers'(valid_bits);
    restart = NumCarriers'(restart_bits);
    for (int c = 0; c < NumCarriers; c++) begin
      fields = $fscanf(stim_fd, "%d %d %d %d", value, ok, invert, word);
      if (fields != 4) begin
        $fatal(1, "stimulus line %0d unreadable", cycles);
      end
      data[c] = FeW'(value);
      plan[c] = '0;
      plan[c].ok = ok[0];
      plan[c].invert = invert[0];
      plan[c].nco_word = FreqWordW'(word);
    end
    done = 1'b0;
  endtask

  initial begin
    bit done;
    watchdog = 0;
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "usage: +stim=<file> +out=<file>");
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
    repeat (5) @(posedge clk);

    // cycle t runs from one falling edge to the next, the first one with reset released is t = 0
    @(negedge clk);
    rst_n  = 1'b1;
    cycles = 0;
    forever begin
      out_re = sample.data.re;
      out_im = sample.data.im;
      $fwrite(out_fd, "%0d %0d %0d %0d\n", sample.valid, sample.carrier, out_re, out_im);
      drive_line(done);
      if (done) begin
        break;
      end
      cycles++;
      @(negedge clk);
    end
    $fclose(out_fd);
    $display("tb_ddc: %0d cycles", cycles);
    $finish;
  end

endmodule
