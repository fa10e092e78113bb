module tb_um_ddc_hb1;

  import iw_pkg::*;
  import iw_ddc_pkg::*;

  // long enough to fill the delay line with zeros, which has no reset
  localparam int unsigned ResetClocks = Hb1Taps + 5;
  localparam bit FirstAtReset = 1'b1;

  logic clk;
  logic rst_n;
  logic first;
  mix_cplx_t mix;
  logic valid;
  hb1_cplx_t data;

  int stim_fd;
  int out_fd;
  int cycles;
  int clocks;
  int max_cycles;
  string stim_path;
  string out_path;

  iw_ddc_hb1 #(
      .FirstAtReset(FirstAtReset)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .first_i(first),
      .mix_i  (mix),
      .valid_o(valid),
      .data_o (data)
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

  // one hex line per clock: mixer output re and im
  task automatic drive_line(output bit done);
    logic [31:0] value_re;
    logic [31:0] value_im;
    int fields;
    fields = $fscanf(stim_fd, "%h %h", value_re, value_im);
    if (fields != 2) begin
      done = 1'b1;
      return;
    end
    mix.re = value_re[MixW-1:0];
    mix.im = value_im[MixW-1:0];
    done   = 1'b0;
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

    rst_n = 1'b0;
    first = FirstAtReset;
    mix   = '0;
    repeat (ResetClocks) @(posedge clk);

    // first_i follows the slot parity as iw_ddc drives it, starting from its reset value
    @(negedge clk);
    rst_n = 1'b1;
    forever begin
      $fwrite(out_fd, "%0d %0d %h %h\n", valid, first, data.re, data.im);
      drive_line(done);
      if (done) begin
        break;
      end
      cycles++;
      @(negedge clk);
      first = ~first;
    end
    $fclose(out_fd);
    $display("tb_um_ddc_hb1: %0d cycles", cycles);
    $finish;
  end

endmodule
