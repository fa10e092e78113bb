`timescale 1ns / 1ps

module tb_eq;
  import iw_pkg::*;
  import iw_eq_recip_pkg::*;

  localparam int unsigned WatchdogClocks = 1_500_000;
  localparam int unsigned RecipLatency = 7;
  localparam int unsigned MmseLatency = 14;
  localparam int unsigned StallPeriod = 1024;
  localparam int unsigned StallClocks = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;
  int log_file;
  string build_dir;

  always #6.5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogClocks) begin
      $display("RESULT test-eq FAIL watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string text);
    $display("ERROR at cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // reciprocal alone
  logic [RecipW-1:0] recip_mant = '0;
  logic [RecipW-1:0] recip_out;

  iw_eq_recip u_recip (
      .clk_i  (clk),
      .mant_i (recip_mant),
      .recip_o(recip_out)
  );

  // mmse alone
  logic mmse_valid_in = 1'b0;
  cplx_t mmse_y = '0;
  cplx_t mmse_h = '0;
  logic [NoiseW-1:0] mmse_noise = '0;
  logic mmse_valid_out;
  logic signed [EqW-1:0] mmse_i;
  logic signed [EqW-1:0] mmse_q;
  logic [RelW-1:0] mmse_rel;

  iw_eq_mmse u_mmse (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (mmse_valid_in),
      .y_i        (mmse_y),
      .h_i        (mmse_h),
      .noise_var_i(mmse_noise),
      .valid_o    (mmse_valid_out),
      .i_o        (mmse_i),
      .q_o        (mmse_q),
      .rel_o      (mmse_rel)
  );

  // whole unit
  re_t re = '0;
  epoch_t [NumCarriers-1:0] epoch = '0;
  logic [NumCarriers-1:0] gap_set = '0;
  logic tvalid;
  logic tready = 1'b0;
  logic [AxisDataW-1:0] tdata;
  logic [AxisUserW-1:0] tuser;
  logic tlast;
  logic [NumCarriers-1:0] admit;
  logic [NumCarriers-1:0] drop;
  logic [NumCarriers-1:0] delivered;

  iw_eq u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .re_i           (re),
      .epoch_i        (epoch),
      .gap_set_i      (gap_set),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .admit_o        (admit),
      .drop_o         (drop),
      .delivered_o    (delivered)
  );

  // ready patterns
  typedef enum int {
    ReadyHigh,
    ReadySpec,
    ReadyRandom,
    ReadyLong
  } ready_mode_e;

  ready_mode_e ready_mode = ReadyHigh;
  int ready_percent = 80;
  longint unsigned long_stall_start = 0;
  int long_stall_len = 0;

  always @(negedge clk) begin
    unique case (ready_mode)
      ReadyHigh: tready <= 1'b1;
      ReadySpec: tready <= ((cycle % StallPeriod) >= StallClocks);
      ReadyRandom: tready <= ($urandom_range(99) < ready_percent);
      ReadyLong:
      tready <= !((cycle >= long_stall_start) && (cycle < long_stall_start + long_stall_len));
    endcase
  end

  // axi rules and logging
  logic prev_stalled = 1'b0;
  logic [AxisDataW-1:0] prev_data;
  logic [AxisUserW-1:0] prev_user;
  logic prev_last;
  longint unsigned transfers = 0;
  longint unsigned busy_clocks = 0;

  always @(posedge clk) begin
    if (rst_n && log_file != 0) begin
      if (prev_stalled && !(tvalid && tdata == prev_data && tuser == prev_user && tlast == prev_last)) begin
        fail("AXI4-Stream payload changed or valid dropped while stalled");
      end
      prev_stalled <= tvalid && !tready;
      prev_data <= tdata;
      prev_user <= tuser;
      prev_last <= tlast;
      if (tvalid && tready) begin
        $fdisplay(log_file, "O %0d %08x %08x %0d", cycle, tdata, tuser, tlast);
        transfers <= transfers + 1;
      end
      for (int c = 0; c < NumCarriers; c++) begin
        if (admit[c]) $fdisplay(log_file, "A %0d %0d", cycle, c);
        if (drop[c]) $fdisplay(log_file, "D %0d %0d", cycle, c);
        if (delivered[c]) $fdisplay(log_file, "V %0d %0d", cycle, c);
        if (gap_set[c]) $fdisplay(log_file, "G %0d %0d", cycle, c);
      end
      if (re.valid) begin
        $fdisplay(log_file, "I %0d %0d %0d %0d %0d %0d %0d %0d %0d %04x %04x %04x %04x %08x",
                  cycle, re.tag.carrier, re.tag.epoch, re.tag.first, re.tag.last, re.tag.frame,
                  re.tag.data_index, re.v, re.pilot, re.y[31:16], re.y[15:0], re.h[31:16],
                  re.h[15:0], re.noise_var);
      end
    end
  end

  // stimulus
  typedef struct {
    int carrier;
    epoch_t epoch;
    int frame;
    int data_index;
  } job_t;

  job_t job_queue[$];
  int frame_count[NumCarriers];
  int data_count[NumCarriers];
  int n_data = 8;
  int gappy = 0;
  int retune_at = -1;
  int retune_carrier = 1;
  // 1 pulses gap_set of the job's own carrier with its first re, 2 that of the next carrier
  int gap_with_first = 0;

  function automatic logic pilot_of(int v, int m);
    int cont[16] = '{9, 81, 129, 177, 228, 276, 324, 363, 405, 444, 492, 540, 591, 639, 687, 759};
    if ((v % 12) == 1 + 3 * (m % 4)) return 1'b1;
    foreach (cont[k]) if (cont[k] == v) return 1'b1;
    return 1'b0;
  endfunction

  task automatic set_epoch(int c);
    epoch[c] = epoch[c] + 1'b1;
    $fdisplay(log_file, "E %0d %0d %0d", cycle, c, epoch[c]);
  endtask

  function automatic int rand_sample(int scale);
    int value;
    value = $urandom_range(2 * scale) - scale;
    return value;
  endfunction

  // streams one job at one RE per clock, or with random idle clocks
  task automatic run_job(job_t job);
    int v;
    int amp_h;
    int amp_y;
    int noise_exp;
    for (int n = 0; n < NumActive; n++) begin
      @(negedge clk);
      while (gappy != 0 && $urandom_range(
          99
      ) < gappy) begin
        re = '0;
        @(negedge clk);
      end
      if (retune_at == n && job.carrier == retune_carrier) begin
        set_epoch(job.carrier);
        retune_at = -1;
      end
      v = (n < int'(DcIndex)) ? n : n + 1;
      amp_h = (n % 97 == 5) ? 0 : ((n % 53 == 7) ? 32767 : 1 << $urandom_range(14, 4));
      amp_y = 1 << $urandom_range(15, 6);
      noise_exp = $urandom_range(31);
      re.valid = 1'b1;
      re.tag.carrier = carrier_t'(job.carrier);
      re.tag.epoch = job.epoch;
      re.tag.kind = SymD;
      re.tag.frame = FrameW'(job.frame);
      re.tag.data_index = DataIdxW'(job.data_index);
      re.tag.win_offset = '0;
      re.tag.bin_shift = '0;
      re.tag.first = (n == 0);
      re.tag.last = (n == NumActive - 1);
      if (gap_with_first != 0) begin
        gap_set = '0;
        if (n == 0) gap_set[(job.carrier+gap_with_first-1)%NumCarriers] = 1'b1;
      end
      re.v = VW'(v);
      re.pilot = pilot_of(v, job.data_index);
      re.y.re = SampleW'(rand_sample(amp_y - 1));
      re.y.im = SampleW'(rand_sample(amp_y - 1));
      re.h.re = SampleW'(rand_sample(amp_h));
      re.h.im = SampleW'(rand_sample(amp_h));
      if (n % 101 == 3) begin
        re.noise_var = '0;
      end else begin
        re.noise_var = NoiseW'($urandom_range(32'hffff_ffff)) >> (31 - noise_exp);
      end
    end
    @(negedge clk);
    re = '0;
    if (gap_with_first != 0) begin
      gap_set = '0;
      gap_with_first = 3 - gap_with_first;
    end
  endtask

  // job engine, one job at a time in trigger order
  logic engine_on = 1'b0;

  initial begin
    forever begin
      @(negedge clk);
      if (engine_on && job_queue.size() != 0) begin
        job_t job;
        job = job_queue.pop_front();
        run_job(job);
      end
    end
  end

  // triggers, one data symbol per carrier per symbol period
  task automatic trigger(int c);
    job_t job;
    job.carrier = c;
    job.epoch = epoch[c];
    job.frame = frame_count[c];
    job.data_index = data_count[c];
    job_queue.push_back(job);
    data_count[c]++;
    if (data_count[c] == n_data) begin
      data_count[c]  = 0;
      frame_count[c] = (frame_count[c] + 1) % 256;
    end
  endtask

  task automatic run_traffic(string name, int periods, int offsets[NumCarriers],
                             logic [NumCarriers-1:0] active);
    $fdisplay(log_file, "P %0d %s", cycle, name);
    for (int p = 0; p < periods; p++) begin
      for (int t = 0; t < int'(ClocksPerSymbol); t++) begin
        @(negedge clk);
        for (int c = 0; c < NumCarriers; c++) begin
          if (active[c] && t == offsets[c]) trigger(c);
        end
      end
    end
  endtask

  task automatic drain();
    ready_mode = ReadyHigh;
    wait (job_queue.size() == 0);
    repeat (MmseLatency + 800) @(posedge clk);
    wait (!tvalid);
    repeat (20) @(posedge clk);
  endtask

  task automatic check_empty(string name);
    #1;
    $display("MEASURED eq %s reserved entries after drain: %0d", name, u_dut.u_buffer.reserved_q);
    if (u_dut.u_buffer.reserved_q != 0 || u_dut.u_buffer.words_q != 0 || u_dut.u_buffer.half_q) begin
      fail($sformatf("%s: buffer not empty after drain", name));
    end
  endtask

  // vector phases for the arithmetic
  task automatic run_recip();
    int out_file;
    out_file = $fopen({build_dir, "/recip_out.txt"}, "w");
    fork
      begin
        for (int m = 1 << (RecipW - 1); m < (1 << RecipW); m++) begin
          @(negedge clk);
          recip_mant = RecipW'(m);
        end
      end
      begin
        @(negedge clk);
        repeat (RecipLatency) @(negedge clk);
        for (int m = 1 << (RecipW - 1); m < (1 << RecipW); m++) begin
          @(negedge clk);
          $fdisplay(out_file, "%0d %0d", m, recip_out);
        end
      end
    join
    $fclose(out_file);
  endtask

  task automatic run_mmse();
    int in_file;
    int out_file;
    int count;
    int yr, yi, hr, hi;
    longint unsigned noise;
    int got;
    in_file = $fopen({build_dir, "/mmse_in.txt"}, "r");
    if (in_file == 0) begin
      fail("mmse vectors missing");
      return;
    end
    out_file = $fopen({build_dir, "/mmse_out.txt"}, "w");
    count = 0;
    fork
      begin
        while (!$feof(
            in_file
        )) begin
          got = $fscanf(in_file, "%d %d %d %d %d\n", yr, yi, hr, hi, noise);
          if (got != 5) break;
          @(negedge clk);
          mmse_valid_in = 1'b1;
          mmse_y.re = SampleW'(yr);
          mmse_y.im = SampleW'(yi);
          mmse_h.re = SampleW'(hr);
          mmse_h.im = SampleW'(hi);
          mmse_noise = NoiseW'(noise);
          count++;
        end
        @(negedge clk);
        mmse_valid_in = 1'b0;
      end
      begin
        forever begin
          @(posedge clk);
          #1;
          if (mmse_valid_out) $fdisplay(out_file, "%0d %0d %0d", mmse_i, mmse_q, mmse_rel);
          if (!mmse_valid_in && !mmse_valid_out && count != 0) break;
        end
      end
    join
    $fclose(in_file);
    $fclose(out_file);
  endtask

  initial begin
    int seed;
    int offsets[NumCarriers];
    int retune_points[3] = '{0, 400, 767};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("build=%s", build_dir)) build_dir = ".";
    void'($urandom(seed));
    log_file = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    run_recip();
    run_mmse();

    log_file = $fopen({build_dir, "/unit.log"}, "w");
    engine_on = 1'b1;

    // specified stall pattern, all four symbol boundaries in one clock
    ready_mode = ReadySpec;
    offsets = '{0, 0, 0, 0};
    run_traffic("spec-aligned", 12, offsets, 4'hf);
    offsets = '{17, 1300, 2411, 3599};
    run_traffic("spec-spread", 6, offsets, 4'hf);
    drain();
    check_empty("spec");

    // full rate output
    $fdisplay(log_file, "P %0d full-rate", cycle);
    for (int k = 0; k < 4; k++) trigger(k % NumCarriers);
    repeat (100) @(negedge clk);
    ready_mode = ReadyHigh;
    begin
      longint unsigned t0;
      longint unsigned n0;
      wait (tvalid);
      t0 = cycle;
      n0 = transfers;
      repeat (2000) @(posedge clk);
      $display("MEASURED eq output rate with ready high: %0.3f RE per clock",
               real'(transfers - n0) / real'(cycle - t0));
    end
    drain();

    // gap_set in the clock of an admission, of the admitted carrier and of another one
    gap_with_first = 1;
    offsets = '{0, 1100, 2300, 3400};
    run_traffic("gap-at-admission", 4, offsets, 4'hf);
    drain();
    gap_with_first = 0;
    check_empty("gap-at-admission");

    // random back-pressure, idle gaps between REs and gap_set pulses
    ready_mode = ReadyRandom;
    ready_percent = 80;
    gappy = 10;
    offsets = '{100, 1500, 2200, 4000};
    fork
      run_traffic("random", 10, offsets, 4'hf);
      begin
        repeat (7) begin
          repeat ($urandom_range(9000, 2000)) @(negedge clk);
          gap_set[$urandom_range(3)] = 1'b1;
          @(negedge clk);
          gap_set = '0;
        end
      end
    join
    gappy = 0;
    drain();
    check_empty("random");

    // long stalls beyond the specification
    ready_mode = ReadyLong;
    long_stall_len = 9000;
    offsets = '{0, 0, 1000, 3000};
    fork
      run_traffic("long-stall", 12, offsets, 4'hf);
      begin
        repeat (3) begin
          repeat (3000) @(negedge clk);
          long_stall_start = cycle;
          repeat (long_stall_len + 9000) @(negedge clk);
        end
      end
    join
    drain();
    check_empty("long-stall");

    // retune of carrier 1 at the first, a middle and the last RE of its job
    ready_mode = ReadySpec;
    offsets = '{0, 500, 1000, 1500};
    foreach (retune_points[k]) begin
      retune_at = retune_points[k];
      run_traffic($sformatf("retune-%0d", retune_at), 2, offsets, 4'hf);
      if (retune_at != -1) fail("retune did not happen");
    end
    drain();
    check_empty("retune");

    $fdisplay(log_file, "P %0d end", cycle);
    $fclose(log_file);
    $display("MEASURED eq clocks simulated: %0d", cycle);
    if (errors == 0) begin
      $display("RESULT eq-testbench PASS");
    end else begin
      $display("RESULT eq-testbench FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
