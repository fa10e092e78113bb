module iw_top_tb;
  import iw_pkg::*;

  localparam realtime ClkHalf = 6.510ns;
  localparam int unsigned ApbTimeout = 64;
  localparam int unsigned ResetClocks = 8;
  localparam int unsigned SetupClocks = 20_000;
  localparam int unsigned PlanClocks = 256;

  typedef enum int {
    StallNone,
    StallPeriodic,
    StallRandom
  } stall_mode_e;

  typedef struct {
    longint clock;
    int carrier;
    carrier_cfg_t cfg;
  } event_t;

  // clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #(ClkHalf) clk_i = ~clk_i;

  // dut ports
  logic [AdcLanes-1:0][AdcW-1:0] adc_data;
  logic [ApbAddrW-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbDataW-1:0] pwdata;
  logic [ApbDataW/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic tvalid;
  logic tready;
  logic [AxisDataW-1:0] tdata;
  logic [AxisUserW-1:0] tuser;
  logic tlast;
  logic irq;
  axis_user_t user;

  assign user = axis_user_t'(tuser);

  iw_ofdm_rx u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .adc_data_i     (adc_data),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .irq_o          (irq)
  );

  // internal reset as the interface document defines it
  logic [1:0] rst_sync_q;
  logic int_rst;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_sync_q <= '0;
    else rst_sync_q <= {rst_sync_q[0], 1'b1};
  end

  assign int_rst = !rst_sync_q[1];

  // clock k of the interface chapter's sample timing, the last edge counted from the first edge
  // at which the internal reset is released
  longint clock_k = -1;

  always_ff @(posedge clk_i) begin
    if (int_rst) clock_k <= -1;
    else clock_k <= clock_k + 1;
  end

  // flops that start in reset see no reset edge at time zero, so checks wait for the first clocks
  logic check_en = 1'b0;

  // test state
  string dir;
  string test_name;
  int errors = 0;
  longint clocks = 0;
  longint watchdog = 0;
  int drain_clocks;
  carrier_cfg_t cfg[NumCarriers];
  logic [DataIdxW-1:0] n_data[NumCarriers];
  logic [NumCarriers-1:0] tb_restart = '0;
  event_t events[$];

  typedef struct {
    longint clock;
    int carrier;
    bit watch;
  } snapshot_t;

  snapshot_t snapshots[$];

  typedef struct {
    longint clock;
    logic [ApbAddrW-1:0] addr;
  } timed_read_t;

  timed_read_t timed_reads[$];

  function automatic void fail(input string text);
    errors++;
    if (errors <= 50) $display("ERROR %0t %s", $time, text);
  endfunction

  // cycle watchdog
  always_ff @(posedge clk_i) begin
    clocks <= clocks + 1;
    if (watchdog != 0 && clocks > watchdog) begin
      $display("RESULT %s FAIL watchdog expired after %0d clocks", test_name, clocks);
      $fatal(1, "watchdog");
    end
  end

  // adc replay
  int adc_fd = 0;
  bit adc_run = 1'b0;
  bit adc_done = 1'b0;
  longint adc_lines = 0;
  longint cycle = -1;

  // cycle is the adc.hex line on the port, and it keeps counting after the file ends
  always_ff @(posedge clk_i) begin
    logic [AdcLanes*AdcW-1:0] word;
    adc_data <= '0;
    if (adc_run && cycle < 0)
      $display(
          "MEASURED adc_first_clock %0d (clock k in which the first adc.hex line is taken)",
          clock_k + 2
      );
    if (adc_run) begin
      cycle <= cycle + 1;
      if (!adc_done) begin
        if ($fscanf(adc_fd, "%h\n", word) == 1) adc_data <= word;
        else adc_done <= 1'b1;
      end
    end
  end

  // stream sink
  stall_mode_e stall_mode = StallNone;
  int stall_period = 1024;
  int stall_stalled = 0;
  logic [31:0] stall_state = 32'h1;
  longint sink_clock = 0;
  bit sink_hold = 1'b0;
  int axis_fd = 0;

  always_ff @(posedge clk_i) begin
    logic [31:0] next;
    bit ready;
    sink_clock <= sink_clock + 1;
    next = stall_state;
    next ^= next << 13;
    next ^= next >> 17;
    next ^= next << 5;
    stall_state <= next;
    case (stall_mode)
      StallPeriodic: ready = (sink_clock % longint'(stall_period)) >= longint'(stall_stalled);
      StallRandom: ready = (next % stall_period) >= stall_stalled;
      default: ready = 1'b1;
    endcase
    tready <= ready && !sink_hold;
  end

  always_ff @(posedge clk_i) begin
    if (!int_rst && tvalid && tready && axis_fd != 0)
      $fwrite(axis_fd, "%0d %08h %08h %0d\n", cycle, tdata, tuser, tlast);
  end

  iw_axis_check u_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .int_rst_i (int_rst),
      .check_en_i(check_en),
      .tvalid_i  (tvalid),
      .tready_i  (tready),
      .tdata_i   (tdata),
      .tuser_i   (tuser),
      .tlast_i   (tlast),
      .n_data_i  (n_data),
      .restart_i (tb_restart)
  );

  // apb and interrupt checks
  a_reset_ready :
  assert property (@(posedge clk_i) disable iff (!check_en) int_rst |-> !pready)
  else fail("pready high during internal reset");

  a_reset_irq :
  assert property (@(posedge clk_i) disable iff (!check_en) int_rst |-> !irq)
  else fail("irq high during internal reset");

  a_apb_known :
  assert property (@(posedge clk_i) disable iff (int_rst) psel && penable |-> !$isunknown(
      pready
  ) && (!pready || !$isunknown(
      pslverr
  )))
  else fail("unknown pready or pslverr in an access phase");

  a_apb_rdata :
  assert property (@(posedge clk_i) disable iff (int_rst)
    psel && penable && pready && !pwrite && !pslverr |-> !$isunknown(
      prdata
  ))
  else fail("unknown prdata on a completed read");

  a_irq_known :
  assert property (@(posedge clk_i) disable iff (int_rst) !$isunknown(irq))
  else fail("unknown irq");

  // apb4 master
  bit apb_trace;

  initial apb_trace = $test$plusargs("trace_apb");

  always_ff @(posedge clk_i) begin
    if (apb_trace && psel)
      $display(
          "apb %0d: %s %03h wdata %08h strb %h penable %b pready %b pslverr %b prdata %08h",
          clocks,
          pwrite ? "write" : "read ",
          paddr,
          pwdata,
          pstrb,
          penable,
          pready,
          pslverr,
          prdata
      );
  end

  int apb_last_waits = 0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // the testbench drives one nanosecond after the clock edge and samples at the edge
  localparam realtime DriveSkew = 1ns;

  // idle bus lines carry junk so that a decode without psel shows up
  task automatic apb_idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'($urandom);
    paddr = ApbAddrW'($urandom);
    pwdata = $urandom;
    pstrb = 4'($urandom);
    pprot = 3'($urandom);
  endtask

  // the setup phase starts one skew after the call, and the task returns one skew after the
  // completing edge, so that calls in a row give back-to-back transfers
  task automatic apb_access(input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [ApbDataW-1:0] wdata, input logic [ApbDataW/8-1:0] strb,
                            output logic [ApbDataW-1:0] rdata, output logic err);
    int waits;
    #(DriveSkew);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : $urandom;
    pstrb = write ? strb : '0;
    pprot = 3'($urandom);
    @(posedge clk_i);
    #(DriveSkew);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk_i);
      if (pready === 1'b1) break;
      waits++;
      if (waits > ApbTimeout) begin
        fail($sformatf(
             "apb %s at %03h: no pready in %0d clocks", write ? "write" : "read", addr, ApbTimeout
             ));
        break;
      end
    end
    rdata = prdata;
    err = pslverr;
    apb_last_waits = waits;
    #(DriveSkew);
    apb_idle();
  endtask

  task automatic apb_write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                           input logic [ApbDataW/8-1:0] strb = '1, input bit expect_err = 1'b0);
    logic [ApbDataW-1:0] rdata;
    logic err;
    apb_access(1'b1, addr, data, strb, rdata, err);
    if (err !== expect_err)
      fail($sformatf("apb write %03h = %08h: pslverr %b, expected %b", addr, data, err, expect_err
           ));
  endtask

  task automatic apb_read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data,
                          input bit expect_err = 1'b0);
    logic err;
    apb_access(1'b0, addr, '0, '0, data, err);
    if (err !== expect_err)
      fail($sformatf("apb read %03h: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic apb_check(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] expected,
                           input logic [ApbDataW-1:0] mask, input string name);
    logic [ApbDataW-1:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf(
           "%s at %03h reads %08h, expected %08h under mask %08h", name, addr, data, expected, mask
           ));
  endtask

  // register helpers
  function automatic logic [ApbAddrW-1:0] carrier_addr(input int carrier,
                                                       input logic [ApbAddrW-1:0] offset);
    return iw_regs_pkg::CarrierBase + ApbAddrW'(carrier) * iw_regs_pkg::CarrierStride + offset;
  endfunction

  function automatic logic [ApbDataW-1:0] strobe_merge(input logic [ApbDataW-1:0] old_value,
                                                       input logic [ApbDataW-1:0] new_value,
                                                       input logic [ApbDataW/8-1:0] strb);
    logic [ApbDataW-1:0] merged;
    merged = old_value;
    for (int b = 0; b < ApbDataW / 8; b++) if (strb[b]) merged[8*b+:8] = new_value[8*b+:8];
    return merged;
  endfunction

  task automatic wait_clocks(input int count);
    repeat (count) @(posedge clk_i);
  endtask

  task automatic wait_cycle(input longint target);
    while (cycle < target && !adc_done) @(posedge clk_i);
  endtask

  // reset edges are placed away from the clock edge
  task automatic assert_reset();
    @(posedge clk_i);
    #3ns rst_ni = 1'b0;
  endtask

  task automatic release_reset();
    @(posedge clk_i);
    #2ns rst_ni = 1'b1;
  endtask

  task automatic wait_reset_done();
    while (int_rst) @(posedge clk_i);
    @(posedge clk_i);
  endtask

  // case files
  // clock and carrier per line, each a point at which take_snapshot reads the carrier
  task automatic read_points(input string name, input bit watch);
    int fd;
    int count;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) return;
    forever begin
      snapshot_t item;
      count = $fscanf(fd, "%d %d\n", item.clock, item.carrier);
      if (count <= 0) break;
      if (count != 2 || item.carrier < 0 || item.carrier >= int'(NumCarriers))
        $fatal(1, "%s line %0d unreadable", name, snapshots.size());
      item.watch = watch;
      snapshots.push_back(item);
    end
    $fclose(fd);
  endtask

  task automatic load_case();
    int fd;
    int count;
    int id;
    longint fields[10];
    longint size;
    string mode;
    int period;
    int stalled;
    int seed;

    fd = $fopen({dir, "/carriers.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/carriers.txt", dir);
    for (int c = 0; c < NumCarriers; c++) begin
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d\n",
          id,
          fields[0],
          fields[1],
          fields[2],
          fields[3],
          fields[4],
          fields[5],
          fields[6],
          fields[7],
          fields[8],
          fields[9]
      );
      if (count != 11 || id != c) $fatal(1, "carriers.txt line %0d unreadable", c);
      cfg[c] = to_cfg(fields);
      n_data[c] = cfg[c].n_data;
    end
    $fclose(fd);

    fd = $fopen({dir, "/events.txt"}, "r");
    if (fd != 0) begin
      forever begin
        event_t item;
        longint clock;
        count = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d\n",
            clock,
            id,
            fields[0],
            fields[1],
            fields[2],
            fields[3],
            fields[4],
            fields[5],
            fields[6],
            fields[7],
            fields[8],
            fields[9]
        );
        if (count <= 0) break;
        if (count != 12 || id < 0 || id >= int'(NumCarriers))
          $fatal(1, "events.txt line %0d unreadable", events.size());
        item.clock = clock;
        item.carrier = id;
        item.cfg = to_cfg(fields);
        events.push_back(item);
      end
      $fclose(fd);
    end

    // counter snapshots, and loop values and state read during the run, in clock order
    read_points("snapshot.txt", 1'b0);
    read_points("watch.txt", 1'b1);
    snapshots.sort(item) with (item.clock);

    fd = $fopen({dir, "/reads.txt"}, "r");
    if (fd != 0) begin
      forever begin
        timed_read_t item;
        count = $fscanf(fd, "%d %h\n", item.clock, item.addr);
        if (count <= 0) break;
        if (count != 2) $fatal(1, "reads.txt line %0d unreadable", timed_reads.size());
        if (timed_reads.size() != 0 && item.clock <= timed_reads[$].clock)
          $fatal(1, "reads.txt line %0d out of order", timed_reads.size());
        timed_reads.push_back(item);
      end
      $fclose(fd);
    end

    fd = $fopen({dir, "/stall.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stall.txt", dir);
    if ($fscanf(fd, "%s %d %d %d", mode, period, stalled, seed) != 4)
      $fatal(1, "stall.txt unreadable");
    $fclose(fd);
    void'($value$plusargs("stall=%s", mode));
    case (mode)
      "none": stall_mode = StallNone;
      "periodic": stall_mode = StallPeriodic;
      "random": stall_mode = StallRandom;
      default: $fatal(1, "unknown stall mode %s", mode);
    endcase
    if (period <= 0 || stalled < 0 || stalled > period) $fatal(1, "bad stall pattern");
    stall_period  = period;
    stall_stalled = stalled;
    stall_state   = (seed == 0) ? 32'h1 : 32'(seed);
    $display("stall %s, %0d of %0d clocks, seed %0d", mode, stalled, period, seed);

    adc_fd = $fopen({dir, "/adc.hex"}, "r");
    if (adc_fd == 0) $fatal(1, "cannot open %s/adc.hex", dir);
    void'($fseek(adc_fd, 0, 2));
    size = $ftell(adc_fd);
    void'($fseek(adc_fd, 0, 0));
    adc_lines = size / (AdcLanes * AdcW / 4 + 1);
    if (adc_lines == 0) $fatal(1, "adc.hex is empty");
    $display("adc.hex: %0d clocks, %0d retune events", adc_lines, events.size());

    axis_fd = $fopen({dir, "/axis.txt"}, "w");
    if (axis_fd == 0) $fatal(1, "cannot write %s/axis.txt", dir);
  endtask

  function automatic carrier_cfg_t to_cfg(input longint fields[10]);
    carrier_cfg_t value;
    value.enable = fields[0] != 0;
    value.center_freq = FreqWordW'(fields[1]);
    value.n_data = DataIdxW'(fields[2]);
    value.det_threshold = 16'(fields[3]);
    value.fail_limit = 4'(fields[4]);
    value.freq_kp_shift = 4'(fields[5]);
    value.freq_ki_shift = 4'(fields[6]);
    value.time_kp_shift = 4'(fields[7]);
    value.time_ki_shift = 4'(fields[8]);
    value.interp_set = 2'(fields[9]);
    return value;
  endfunction

  // carrier configuration
  task automatic write_shadow(input int carrier, input carrier_cfg_t value);
    apb_write(carrier_addr(carrier, iw_regs_pkg::OffCtrl), 32'(value.enable));
    apb_write(carrier_addr(carrier, iw_regs_pkg::OffCenterFreq), value.center_freq);
    apb_write(carrier_addr(carrier, iw_regs_pkg::OffNData), 32'(value.n_data));
    apb_write(carrier_addr(carrier, iw_regs_pkg::OffDetect), {
              12'd0, value.fail_limit, value.det_threshold});
    apb_write(
        carrier_addr(carrier, iw_regs_pkg::OffLoop), {
        16'd0, value.time_ki_shift, value.time_kp_shift, value.freq_ki_shift, value.freq_kp_shift});
    apb_write(carrier_addr(carrier, iw_regs_pkg::OffInterp), 32'(value.interp_set));
  endtask

  task automatic apply_carrier(input int carrier);
    apb_write(carrier_addr(carrier, iw_regs_pkg::OffApply), 32'h1);
    tb_restart[carrier] = 1'b1;
    @(posedge clk_i);
    #(DriveSkew);
    tb_restart[carrier] = 1'b0;
  endtask

  task automatic read_status(input int carrier, output logic [31:0] status);
    apb_read(carrier_addr(carrier, iw_regs_pkg::OffStatus), status);
  endtask

  function automatic logic [ApbAddrW-1:0] counter_addr(input int carrier, input int counter);
    return carrier_addr(carrier, iw_regs_pkg::OffCntFrames + ApbAddrW'(4 * counter));
  endfunction

  task automatic read_counter(input int carrier, input int counter, output logic [31:0] value);
    apb_read(counter_addr(carrier, counter), value);
  endtask

  // shadow copies and applies of all four carriers, then their status
  task automatic configure_all();
    logic [31:0] status;
    apb_write(iw_regs_pkg::AddrIrqEnable, 32'h3f3f_3f3f);
    for (int c = 0; c < NumCarriers; c++) write_shadow(c, cfg[c]);
    for (int c = 0; c < NumCarriers; c++) apply_carrier(c);

    // the stage planner is given a generous margin, far less than the lead-in of every case
    wait_clocks(PlanClocks);
    for (int c = 0; c < NumCarriers; c++) begin
      read_status(c, status);
      if (status[5] !== cfg[c].enable)
        fail($sformatf(
             "carrier %0d STATUS.ENABLED %b after apply, expected %b", c, status[5], cfg[c].enable
             ));
      if (status[4] !== 1'b0) fail($sformatf("carrier %0d apply refused for N_D", c));
      if (cfg[c].enable && (status[2] !== 1'b1 || status[3] !== 1'b0))
        fail($sformatf("carrier %0d has no stage plan after apply (STATUS %08h)", c, status));
    end
  endtask

  // the first adc.hex line is taken in a clock k with k mod 4 = AdcFirstClockPhase, so that the
  // decimation phase of every carrier against the vectors is the one the model assumes
  localparam longint AdcFirstClockPhase = 2;

  task automatic start_replay();
    for (int edges = 0; edges < 4; edges++) begin
      @(posedge clk_i);
      #(DriveSkew);
      if (clock_k >= 0 && (clock_k + 2) % 4 == AdcFirstClockPhase) break;
    end
    if (clock_k < 0 || (clock_k + 2) % 4 != AdcFirstClockPhase)
      fail($sformatf("replay starts after clock %0d, off its clock phase", clock_k));
    adc_run = 1'b1;
  endtask

  // retunes at the adc.hex line given by the case, and counter snapshots in between
  int snapshot_fd = 0;
  int watch_fd = 0;

  task automatic retune(input event_t item);
    wait_cycle(item.clock - 32);
    write_shadow(item.carrier, item.cfg);
    wait_cycle(item.clock - 3);
    if (adc_done) fail($sformatf("retune at clock %0d after the end of adc.hex", item.clock));
    $display("retune of carrier %0d at clock %0d", item.carrier, cycle);
    apply_carrier(item.carrier);
    n_data[item.carrier] = item.cfg.n_data;
    cfg[item.carrier] = item.cfg;
  endtask

  task automatic take_snapshot(input snapshot_t item);
    logic [31:0] value;
    int fd;
    fd = item.watch ? watch_fd : snapshot_fd;
    wait_cycle(item.clock);
    if (adc_done)
      fail($sformatf("counter snapshot at clock %0d after the end of adc.hex", item.clock));
    $fwrite(fd, "%0d %0d", item.carrier, cycle);
    for (int n = 0; n < 8; n++) begin
      read_counter(item.carrier, n, value);
      $fwrite(fd, " %0d", value);
    end
    apb_read(carrier_addr(item.carrier, iw_regs_pkg::OffInFlight), value);
    $fwrite(fd, " %0d", value);
    apb_read(carrier_addr(item.carrier, iw_regs_pkg::OffIntOffset), value);
    $fwrite(fd, " %0d", $signed(value));
    apb_read(carrier_addr(item.carrier, iw_regs_pkg::OffFracOffset), value);
    if (!item.watch) begin
      $fwrite(fd, " %0d\n", $signed(value));
      return;
    end
    $fwrite(fd, " %0d", $signed(value));
    apb_read(carrier_addr(item.carrier, iw_regs_pkg::OffFreqLoop), value);
    $fwrite(fd, " %0d", $signed(value));
    apb_read(carrier_addr(item.carrier, iw_regs_pkg::OffTimeLoop), value);
    $fwrite(fd, " %0d", $signed(value));
    apb_read(carrier_addr(item.carrier, iw_regs_pkg::OffStatus), value);
    $fwrite(fd, " %0d", value);
    apb_read(iw_regs_pkg::AddrIrqStatus, value);
    $fwrite(fd, " %0d\n", value);
  endtask

  // register reads at the adc.hex line given in reads.txt, written to reads_out.txt
  int reads_fd = 0;

  task automatic take_read(input timed_read_t item);
    logic [31:0] value;
    wait_cycle(item.clock);
    if (adc_done) fail($sformatf("timed read at clock %0d after the end of adc.hex", item.clock));
    apb_read(item.addr, value);
    $fwrite(reads_fd, "%0d %03h %0d\n", item.clock, item.addr, value);
  endtask

  task automatic run_events();
    int next_event = 0;
    int next_snapshot = 0;
    int next_read = 0;
    longint snapshot_clock;
    longint read_clock;
    longint event_clock;
    foreach (snapshots[k]) begin
      if (snapshots[k].watch && watch_fd == 0) begin
        watch_fd = $fopen({dir, "/watch_counters.txt"}, "w");
        if (watch_fd == 0) $fatal(1, "cannot write %s/watch_counters.txt", dir);
      end
      if (!snapshots[k].watch && snapshot_fd == 0) begin
        snapshot_fd = $fopen({dir, "/snapshot_counters.txt"}, "w");
        if (snapshot_fd == 0) $fatal(1, "cannot write %s/snapshot_counters.txt", dir);
      end
    end
    if (timed_reads.size() != 0) begin
      reads_fd = $fopen({dir, "/reads_out.txt"}, "w");
      if (reads_fd == 0) $fatal(1, "cannot write %s/reads_out.txt", dir);
    end
    while (next_event < events.size() || next_snapshot < snapshots.size() ||
           next_read < timed_reads.size()) begin
      snapshot_clock = (next_snapshot < snapshots.size()) ? snapshots[next_snapshot].clock :
          longint'(64'h7fff_ffff_ffff_ffff);
      read_clock = (next_read < timed_reads.size()) ? timed_reads[next_read].clock :
          longint'(64'h7fff_ffff_ffff_ffff);
      event_clock = (next_event < events.size()) ? events[next_event].clock - 32 :
          longint'(64'h7fff_ffff_ffff_ffff);
      if (read_clock < snapshot_clock && read_clock < event_clock) begin
        take_read(timed_reads[next_read]);
        next_read++;
      end else if (snapshot_clock < event_clock) begin
        take_snapshot(snapshots[next_snapshot]);
        next_snapshot++;
      end else begin
        retune(events[next_event]);
        next_event++;
      end
    end
    if (snapshot_fd != 0) $fclose(snapshot_fd);
    if (watch_fd != 0) $fclose(watch_fd);
    if (reads_fd != 0) $fclose(reads_fd);
  endtask

  task automatic wait_end();
    while (!adc_done) @(posedge clk_i);
    wait_clocks(drain_clocks);
  endtask

  // end of test: registers to counters.txt and stream against counters
  longint delivered_base[NumCarriers];

  task automatic read_back(input bit clear_check);
    int fd;
    logic [31:0] value;
    logic [31:0] counts[NumCarriers][8];
    logic [31:0] irq_status;
    logic [31:0] irq_status_end;
    logic [31:0] queue_max;

    fd = $fopen({dir, "/counters.txt"}, "w");
    if (fd == 0) $fatal(1, "cannot write %s/counters.txt", dir);
    for (int k = 0; k < int'(iw_regs_pkg::NumRegs); k++) begin
      apb_read(iw_regs_pkg::RegAddr[k], value);
      $fwrite(fd, "%s %0d\n", iw_regs_pkg::RegName[k], value);
      if (iw_regs_pkg::RegAddr[k] == iw_regs_pkg::AddrIrqStatus) irq_status = value;
      if (iw_regs_pkg::RegAddr[k] == iw_regs_pkg::AddrJobQueueMax) queue_max = value;
      for (int c = 0; c < NumCarriers; c++) begin
        for (int n = 0; n < 8; n++) begin
          if (iw_regs_pkg::RegAddr[k] == counter_addr(c, n)) counts[c][n] = value;
        end
      end
    end
    $fclose(fd);
    apb_read(iw_regs_pkg::AddrIrqStatus, irq_status_end);
    wait_clocks(2);
    $display("MEASURED job_queue_max %0d", queue_max);

    for (int c = 0; c < NumCarriers; c++) begin
      longint counted;
      longint seen;
      $display(
          "counters carrier %0d: frames %0d delivered %0d out_drop %0d fft_drop %0d discard %0d slip %0d lock_loss %0d rsearch_fail %0d",
          c, counts[c][0], counts[c][1], counts[c][2], counts[c][3], counts[c][4], counts[c][5],
          counts[c][6], counts[c][7]);
      $display("MEASURED carrier %0d symbols_delivered %0d missing %0d gaps %0d", c,
               u_check.symbols[c], u_check.missing[c], u_check.gaps[c]);
      seen = longint'(u_check.symbols[c]) - delivered_base[c];
      if (longint'(counts[c][iw_regs_pkg::CntDelivered]) != seen)
        fail($sformatf(
             "carrier %0d CNT_DELIVERED %0d, stream shows %0d symbols",
             c,
             counts[c][iw_regs_pkg::CntDelivered],
             seen
             ));
      counted = longint'(counts[c][iw_regs_pkg::CntOutDrop]) +
          longint'(counts[c][iw_regs_pkg::CntFftDrop]) + longint'(counts[c][iw_regs_pkg::CntDiscard]);
      if (longint'(u_check.missing[c]) > counted)
        fail($sformatf(
             "carrier %0d: %0d symbols missing from the stream, %0d counted",
             c,
             u_check.missing[c],
             counted
             ));

      // cause bits against counters, read before and after them because events go on
      for (int n = 0; n < 6; n++) begin
        int counter;
        bit set_before;
        bit set_after;
        counter = cause_counter(n);
        if (counter < 0) continue;
        set_before = irq_status[c*iw_regs_pkg::IrqCauseStride+n];
        set_after  = irq_status_end[c*iw_regs_pkg::IrqCauseStride+n];
        if (set_before && counts[c][counter] == 0)
          fail($sformatf("carrier %0d cause %0d set with its counter at zero", c, n));
        if (!set_after && counts[c][counter] != 0)
          fail($sformatf(
               "carrier %0d cause %0d clear with its counter at %0d", c, n, counts[c][counter]));
      end
    end
    if (irq_status_end != 0 && irq !== 1'b1)
      fail($sformatf("irq_o %b with IRQ_STATUS %08h fully enabled", irq, irq_status_end));

    // clearing every counter of a stopped carrier must leave zeros
    if (clear_check) begin
      for (int c = 0; c < NumCarriers; c++) begin
        apb_write(carrier_addr(c, iw_regs_pkg::OffCtrl), 32'h0);
        apply_carrier(c);
      end
      wait_clocks(4);
      for (int c = 0; c < NumCarriers; c++) begin
        apb_write(carrier_addr(c, iw_regs_pkg::OffCntClear), 32'hff);
        for (int n = 0; n < 8; n++) begin
          read_counter(c, n, value);
          if (value !== 32'h0)
            fail($sformatf("carrier %0d counter %0d reads %0d after CNT_CLEAR", c, n, value));
        end
      end
      apb_write(iw_regs_pkg::AddrIrqStatus, 32'hffff_ffff);
      apb_check(iw_regs_pkg::AddrIrqStatus, 32'h0, 32'hffff_ffff, "IRQ_STATUS after clear");
      wait_clocks(2);
      if (irq !== 1'b0) fail("irq_o high after every cause was cleared");
    end
  endtask

  function automatic int cause_counter(input int cause);
    case (cause)
      iw_regs_pkg::IrqFrame: return iw_regs_pkg::CntFrames;
      iw_regs_pkg::IrqLockLoss: return iw_regs_pkg::CntLockLoss;
      iw_regs_pkg::IrqOutDrop: return iw_regs_pkg::CntOutDrop;
      iw_regs_pkg::IrqFftDrop: return iw_regs_pkg::CntFftDrop;
      iw_regs_pkg::IrqRsearchFail: return iw_regs_pkg::CntRsearchFail;
      default: return -1;
    endcase
  endfunction

  // stream tests
  task automatic run_stream();
    configure_all();
    start_replay();
    run_events();
    wait_end();
    read_back(1'b1);
  endtask

  // restart through APPLY at the first, middle and last RE of one carrier's symbol
  task automatic run_restart();
    int carrier;
    int positions[3] = '{0, 384, 767};
    longint limit;
    logic [31:0] discard_start;
    logic [31:0] discard_end;
    int starts;

    if (!$value$plusargs("restart_carrier=%d", carrier)) carrier = 1;
    configure_all();
    start_replay();
    foreach (positions[k]) begin
      read_counter(carrier, iw_regs_pkg::CntDiscard, discard_start);
      while (!adc_done && !(tvalid && tready && !int_rst && u_check.count_q == positions[k] &&
                            (positions[k] == 0 ? user.carrier ==
                                                 carrier_t'(carrier) :
                                                 u_check.head_q.carrier == carrier_t'(carrier))))
      @(posedge clk_i);
      if (adc_done) begin
        fail($sformatf("carrier %0d delivered no symbol for restart %0d", carrier, k));
        break;
      end
      starts = u_check.starts[carrier];
      $display("restart of carrier %0d at RE %0d, clock %0d", carrier, positions[k], cycle);
      apply_carrier(carrier);
      // symbols admitted before the restart still leave whole and carry no gap; the first
      // symbol of the new epoch cannot start sooner than three symbol periods later
      limit = cycle + 3 * ClocksPerSymbol;
      while (!adc_done && cycle < limit) @(posedge clk_i);
      starts = u_check.starts[carrier];
      limit  = cycle + 4 * 6 * ClocksPerSymbol;
      while (!adc_done && cycle < limit && u_check.starts[carrier] == starts) @(posedge clk_i);
      if (u_check.starts[carrier] == starts) begin
        fail($sformatf("carrier %0d delivered nothing after restart %0d", carrier, k));
        break;
      end
      read_counter(carrier, iw_regs_pkg::CntDiscard, discard_end);
      $display("MEASURED restart %0d discarded %0d gap %0d", k, discard_end - discard_start,
               u_check.start_gap[carrier]);
      if (u_check.start_gap[carrier] != (discard_end != discard_start))
        fail($sformatf(
             "restart %0d: gap %0d on the first symbol, %0d symbols discarded",
             k,
             u_check.start_gap[carrier],
             discard_end - discard_start
             ));
    end
    wait_end();
    read_back(1'b0);
    for (int c = 0; c < NumCarriers; c++) begin
      if (c == carrier || !cfg[c].enable) continue;
      if (u_check.gaps[c] != 0 || u_check.missing[c] != 0)
        fail($sformatf("carrier %0d lost symbols while carrier %0d restarted", c, carrier));
    end
  endtask

  // transform drop: the transform input is held from the end of the symbol two before the
  // target until the target has started, so that the target finds both buffers of its carrier
  // waiting, as beyond the specified load
  typedef struct {
    int frame;
    int index;
    bit gap;
  } head_t;

  head_t drop_heads[$];

  always @(posedge clk_i) begin
    if (test_name == "fft_drop" && !int_rst && tvalid && tready && u_check.count_q == 0 &&
        !$isunknown(tuser))
      drop_heads.push_back('{int'(user.frame), int'(user.data_index), user.gap});
  end

  function automatic int mod4(input int value);
    return ((value % 4) + 4) % 4;
  endfunction

  // the stale rule of the interface chapter for one lost data symbol of a frame
  function automatic bit stale_after_drop(input int m, input int n_d, input int lost);
    for (int r = 0; r < 4; r++) begin
      int early;
      int chosen[2];
      int count;
      early = m - mod4(m - r);
      chosen[0] = (early < 0) ? -1 : early;
      count = 1;
      if (early < m && early + 4 <= n_d - 1) begin
        chosen[1] = early + 4;
        count = 2;
      end
      for (int k = 0; k < count; k++) begin
        int low;
        int high;
        low  = (chosen[k] < m) ? chosen[k] : m;
        high = (chosen[k] < m) ? m : chosen[k];
        if (lost >= low && lost <= high) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic run_fft_drop();
    int carrier;
    int frame;
    int index;
    int n_d;
    int seen;
    logic [31:0] fft_drops;
    logic [31:0] out_drops;
    logic [31:0] discards;
    logic [31:0] delivered;

    if (!$value$plusargs("drop_carrier=%d", carrier)) carrier = 0;
    if (!$value$plusargs("drop_frame=%d", frame)) frame = 1;
    if (!$value$plusargs("drop_index=%d", index)) index = 4;
    n_d = int'(cfg[carrier].n_data);
    if (index < 2 || index >= n_d) $fatal(1, "drop_index %0d outside 2 .. N_D - 1", index);
    configure_all();
    start_replay();

    while (!adc_done && !(u_dut.u_fft.u_sched.in_valid_q && u_dut.u_fft.u_sched.in_tag_q.last &&
                          u_dut.u_fft.u_sched.in_tag_q.carrier == carrier_t'(carrier) &&
                          u_dut.u_fft.u_sched.in_tag_q.kind == SymD &&
                          int'(u_dut.u_fft.u_sched.in_tag_q.frame) == frame &&
                          int'(u_dut.u_fft.u_sched.in_tag_q.data_index) == index - 2))
    @(posedge clk_i);
    #1ns force u_dut.u_fft.u_sched.eligible = '0;
    $display("transform input held from clock %0d", cycle);
    while (!adc_done && !(u_dut.u_fft.u_sched.in_valid_q && u_dut.u_fft.u_sched.in_tag_q.first &&
                          u_dut.u_fft.u_sched.in_tag_q.carrier == carrier_t'(carrier) &&
                          u_dut.u_fft.u_sched.in_tag_q.kind == SymD &&
                          int'(u_dut.u_fft.u_sched.in_tag_q.data_index) == index))
    @(posedge clk_i);
    wait_clocks(2);
    #1ns release u_dut.u_fft.u_sched.eligible;
    $display("transform input released at clock %0d", cycle);
    if (adc_done) fail("the symbol to drop never reached the transform");

    wait_end();
    read_counter(carrier, iw_regs_pkg::CntFftDrop, fft_drops);
    read_counter(carrier, iw_regs_pkg::CntOutDrop, out_drops);
    read_counter(carrier, iw_regs_pkg::CntDiscard, discards);
    read_counter(carrier, iw_regs_pkg::CntDelivered, delivered);
    $display("MEASURED fft_drop counters fft_drop %0d out_drop %0d discard %0d delivered %0d",
             fft_drops, out_drops, discards, delivered);
    if (fft_drops != 1 || out_drops != 0 || discards != 0)
      fail($sformatf("counters fft_drop %0d out_drop %0d discard %0d, expected 1, 0, 0",
                     fft_drops, out_drops, discards));
    if (u_check.missing[carrier] != 1)
      fail($sformatf("%0d symbols missing from the stream, expected 1", u_check.missing[carrier]));

    // gap on the stale symbols of the frame and on the first symbol after the lost one
    seen = 0;
    foreach (drop_heads[k]) begin
      bit want;
      want = 1'b0;
      if (drop_heads[k].frame == frame && drop_heads[k].index == index)
        fail($sformatf("dropped symbol %0d/%0d was delivered", frame, index));
      if (drop_heads[k].frame == frame)
        want = stale_after_drop(drop_heads[k].index, n_d, index);
      if (drop_heads[k].frame == frame && drop_heads[k].index == index + 1) want = 1'b1;
      if (index == n_d - 1 && drop_heads[k].frame == frame + 1 && drop_heads[k].index == 0)
        want = 1'b1;
      if (drop_heads[k].gap) seen++;
      $display("symbol %0d/%0d gap %0d expected %0d", drop_heads[k].frame, drop_heads[k].index,
               drop_heads[k].gap, want);
      if (drop_heads[k].gap != want)
        fail($sformatf("symbol %0d/%0d gap %0d, expected %0d", drop_heads[k].frame,
                       drop_heads[k].index, drop_heads[k].gap, want));
    end
    $display("MEASURED fft_drop symbols %0d with gap %0d", drop_heads.size(), seen);
    read_back(1'b0);
  endtask

  // resets at start, under an access and in mid-traffic
  task automatic run_reset();
    logic [31:0] value;
    logic [ApbAddrW-1:0] freq_addr;
    logic [ApbAddrW-1:0] nd_addr;
    int symbols_start;

    freq_addr = carrier_addr(0, iw_regs_pkg::OffCenterFreq);
    nd_addr   = carrier_addr(0, iw_regs_pkg::OffNData);

    // write in the first cycle after rst_ni rises
    release_reset();
    apb_write(freq_addr, 32'ha5c3_0f96);
    $display("MEASURED apb_waits_first_write %0d", apb_last_waits);
    if (apb_last_waits != 2)
      fail($sformatf("first write after reset took %0d wait states, expected 2", apb_last_waits));
    apb_check(freq_addr, 32'ha5c3_0f96, '1, "write in the first cycle after reset");

    // read in the first cycle after rst_ni rises
    assert_reset();
    wait_clocks(4);
    release_reset();
    apb_read(freq_addr, value);
    $display("MEASURED apb_waits_first_read %0d", apb_last_waits);
    if (apb_last_waits != 2)
      fail($sformatf("first read after reset took %0d wait states, expected 2", apb_last_waits));
    if (value !== 32'h0) fail($sformatf("CENTER_FREQ reads %08h after reset, expected 0", value));

    // access started while rst_ni is low
    assert_reset();
    wait_clocks(2);
    fork
      apb_write(nd_addr, 32'h8);
      begin
        wait_clocks(3);
        #2ns rst_ni = 1'b1;
      end
    join
    apb_check(nd_addr, 32'h8, '1, "write under way when the reset ended");

    // reset in mid-traffic with a transfer stalled
    configure_all();
    start_replay();
    while (!adc_done && !(u_check.symbols.sum() > 0 && u_check.count_q >= 300)) @(posedge clk_i);
    if (adc_done) begin
      fail("no output before the reset in mid-traffic");
      return;
    end
    #(DriveSkew);
    sink_hold = 1'b1;
    wait_clocks(3);
    if (tvalid !== 1'b1) fail("tvalid low in the middle of a stalled symbol");
    #3ns rst_ni = 1'b0;
    #1ns;
    if (tvalid !== 1'b0 || pready !== 1'b0 || irq !== 1'b0)
      fail($sformatf("tvalid %b pready %b irq %b right after rst_ni fell", tvalid, pready, irq));
    wait_clocks(6);
    release_reset();
    sink_hold = 1'b0;

    // write and read in the first cycle after the reset in mid-traffic, adc input running
    apb_write(freq_addr, 32'h5a3c_f069);
    $display("MEASURED apb_waits_first_write_mid_traffic %0d", apb_last_waits);
    if (apb_last_waits != 2)
      fail($sformatf(
           "first write after the reset in mid-traffic took %0d wait states, expected 2",
           apb_last_waits
           ));
    apb_check(freq_addr, 32'h5a3c_f069, '1,
              "write in the first cycle after the reset in mid-traffic");
    if (tvalid !== 1'b0) fail("tvalid high right after the reset in mid-traffic");
    foreach (delivered_base[c]) delivered_base[c] = longint'(u_check.symbols[c]);
    symbols_start = u_check.symbols.sum();
    configure_all();
    wait_end();
    $display("MEASURED symbols_after_reset %0d", u_check.symbols.sum() - symbols_start);
    if (u_check.symbols.sum() == symbols_start)
      fail("no symbol delivered after the reset in mid-traffic");
    read_back(1'b0);
  endtask

  // restart in the clock of a data_start or an out_admit event of the carrier
  // clocks counts rising edges; a transfer started with clocks at n - 2 completes at edge n, and
  // a read completing there shows the state after edge n - 2, sampled at the end of its setup phase
  task automatic read_at(input longint at_clock, input logic [ApbAddrW-1:0] addr,
                         output logic [31:0] value);
    #(DriveSkew);
    if (clocks > at_clock - 2)
      fail($sformatf("read for edge %0d requested at %0d", at_clock, clocks));
    while (clocks < at_clock - 2) begin
      @(posedge clk_i);
      #(DriveSkew);
    end
    apb_read(addr, value);
    if (clocks != at_clock)
      fail($sformatf("read meant for edge %0d completed at %0d", at_clock, clocks));
  endtask

  task automatic write_at(input longint at_clock, input logic [ApbAddrW-1:0] addr,
                          input logic [31:0] value);
    #(DriveSkew);
    if (clocks > at_clock - 2)
      fail($sformatf("write for edge %0d requested at %0d", at_clock, clocks));
    while (clocks < at_clock - 2) begin
      @(posedge clk_i);
      #(DriveSkew);
    end
    apb_write(addr, value);
    if (clocks != at_clock)
      fail($sformatf("write meant for edge %0d completed at %0d", at_clock, clocks));
  endtask

  // finds the clock of a step of IN_FLIGHT in the given direction by polling it, then the same
  // clock one frame later, where the symbol period repeats exactly on a carrier without offsets
  task automatic find_event(input int carrier, input int step, input longint frame_clocks,
                            output longint event_clock);
    logic [ApbAddrW-1:0] addr;
    logic [31:0] previous;
    logic [31:0] value;
    logic [31:0] value_early;
    logic [31:0] value_late;
    longint at_clock;
    longint found;

    addr = carrier_addr(carrier, iw_regs_pkg::OffInFlight);
    event_clock = -1;
    found = -1;
    at_clock = clocks + 4;
    read_at(at_clock, addr, previous);
    for (int k = 0; k < int'(ClocksPerSymbol) && !adc_done; k++) begin
      at_clock += 2;
      read_at(at_clock, addr, value);
      if (int'(value) - int'(previous) == step) begin
        found = at_clock - 3;
        break;
      end
      previous = value;
    end
    if (found < 0) begin
      fail($sformatf("carrier %0d: no IN_FLIGHT step of %0d within a symbol period", carrier, step
           ));
      return;
    end

    // the step lies in clock found or found + 1
    read_at(found + frame_clocks, addr, value_early);
    read_at(found + frame_clocks + 2, addr, value_late);
    if (int'(value_late) - int'(value_early) == step) event_clock = found;
    else event_clock = found + 1;
    $display("carrier %0d: IN_FLIGHT steps by %0d in clock %0d (%0d, %0d then %0d, %0d)", carrier,
             step, event_clock, previous, value, value_early, value_late);
  endtask

  // symbol heads per carrier, counted at the edge of their first transfer
  int heads[NumCarriers];

  always_ff @(posedge clk_i) begin
    if (!int_rst && tvalid && tready && u_check.count_q == 0)
      heads[int'(user.carrier)] <= heads[int'(user.carrier)] + 1;
  end

  task automatic run_restart_clock();
    int carrier;
    int steps[2] = '{1, -1};
    string names[2] = '{"data_start", "out_admit"};
    longint frame_clocks;
    longint event_clock;
    longint write_clock;
    logic [31:0] in_flight;
    logic [31:0] discard_start;
    logic [31:0] discard_end;
    int starts;
    int expected;
    int heads_start;
    int late;

    if (!$value$plusargs("restart_carrier=%d", carrier)) carrier = 0;
    frame_clocks = (longint'(cfg[carrier].n_data) + 2) * longint'(ClocksPerSymbol);
    configure_all();
    start_replay();
    foreach (steps[k]) begin
      // a steady stream first
      starts = u_check.starts[carrier];
      while (!adc_done && u_check.starts[carrier] == starts) @(posedge clk_i);
      wait_clocks(int'(frame_clocks));
      if (adc_done) begin
        fail($sformatf("carrier %0d not delivering before the %s restart", carrier, names[k]));
        break;
      end

      find_event(carrier, steps[k], frame_clocks, event_clock);
      if (event_clock < 0) continue;

      // apply completes at edge e, so the restart is in clock e + 1, the event's clock
      write_clock = event_clock + 2 * frame_clocks - 1;
      read_counter(carrier, iw_regs_pkg::CntDiscard, discard_start);
      read_at(write_clock - 2, carrier_addr(carrier, iw_regs_pkg::OffInFlight), in_flight);
      write_at(write_clock, carrier_addr(carrier, iw_regs_pkg::OffApply), 32'h1);
      tb_restart[carrier] = 1'b1;
      @(posedge clk_i);
      #(DriveSkew);
      tb_restart[carrier] = 1'b0;
      heads_start = heads[carrier];
      wait_clocks(8);
      read_counter(carrier, iw_regs_pkg::CntDiscard, discard_end);

      // every symbol started before or in the restart clock is delivered or counted; the old
      // symbols that still leave begin within three symbol periods, before any new one
      wait_clocks(3 * ClocksPerSymbol);
      late = heads[carrier] - heads_start;
      expected = int'(in_flight) + (steps[k] > 0 ? 1 : 0) - late;
      $display(
          "MEASURED restart_in_%s_clock in_flight %0d delivered_after %0d discarded %0d expected %0d",
          names[k], in_flight, late, discard_end - discard_start, expected);
      if (int'(discard_end - discard_start) != expected)
        fail($sformatf(
             "restart in the clock of %s: CNT_DISCARD grew by %0d, %0d in flight and %0d delivered after it, expected %0d",
             names[k],
             discard_end - discard_start,
             in_flight,
             late,
             expected
             ));
    end
    wait_end();
    read_back(1'b0);
  endtask

  // every apply of a centre without a stage plan raises CFG_ERR
  task automatic run_cfg_err();
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] cause;
    carrier_cfg_t good;
    carrier_cfg_t bad;

    bad   = cfg[0];
    good  = cfg[1];
    cause = 32'(1) << iw_regs_pkg::IrqCfgErr;
    apb_write(iw_regs_pkg::AddrIrqEnable, cause);
    write_shadow(0, bad);
    for (int k = 0; k < 3; k++) begin
      apb_write(iw_regs_pkg::AddrIrqStatus, '1);
      apply_carrier(0);
      wait_clocks(PlanClocks);
      read_status(0, status);
      apb_read(iw_regs_pkg::AddrIrqStatus, value);
      $display("MEASURED cfg_err_apply %0d plan_error %0d cause %0d irq %0d", k, status[3],
               value[iw_regs_pkg::IrqCfgErr], irq);
      if (status[3] !== 1'b1 || status[2] !== 1'b0)
        fail($sformatf(
             "apply %0d of centre word %08h: STATUS %08h, expected PLAN_ERROR",
             k,
             bad.center_freq,
             status
             ));
      if (value !== cause)
        fail($sformatf(
             "apply %0d of the same invalid centre: IRQ_STATUS %08h, expected %08h", k, value, cause
             ));
      if (irq !== 1'b1) fail($sformatf("apply %0d of an invalid centre: irq_o low", k));
      wait_clocks(ClocksPerSymbol);
    end

    // a second apply that waits for the hold-off raises it again when it is carried out
    apb_write(iw_regs_pkg::AddrIrqStatus, '1);
    apply_carrier(0);
    apply_carrier(0);
    wait_clocks(PlanClocks);
    apb_write(iw_regs_pkg::AddrIrqStatus, '1);
    apb_read(iw_regs_pkg::AddrIrqStatus, value);
    if (value !== '0) fail($sformatf("IRQ_STATUS %08h after clearing", value));
    wait_clocks(ClocksPerSymbol);
    read_status(0, status);
    apb_read(iw_regs_pkg::AddrIrqStatus, value);
    $display("MEASURED cfg_err_waiting_apply plan_error %0d cause %0d", status[3],
             value[iw_regs_pkg::IrqCfgErr]);
    if (status[3] !== 1'b1 || value !== cause)
      fail($sformatf(
           "apply carried out after the hold-off: STATUS %08h IRQ_STATUS %08h", status, value));
    wait_clocks(ClocksPerSymbol);

    // a refused N_D raises it on every apply as well
    apb_write(carrier_addr(0, iw_regs_pkg::OffNData), 32'd6);
    for (int k = 0; k < 2; k++) begin
      apb_write(iw_regs_pkg::AddrIrqStatus, '1);
      apb_write(carrier_addr(0, iw_regs_pkg::OffApply), 32'h1);
      wait_clocks(4);
      read_status(0, status);
      apb_read(iw_regs_pkg::AddrIrqStatus, value);
      if (status[4] !== 1'b1 || value !== cause)
        fail($sformatf("refused apply %0d: STATUS %08h IRQ_STATUS %08h", k, status, value));
      wait_clocks(ClocksPerSymbol);
    end

    // a valid centre clears PLAN_ERROR and raises nothing
    apb_write(iw_regs_pkg::AddrIrqStatus, '1);
    write_shadow(0, good);
    apply_carrier(0);
    wait_clocks(PlanClocks);
    read_status(0, status);
    apb_read(iw_regs_pkg::AddrIrqStatus, value);
    if (status[2] !== 1'b1 || status[3] !== 1'b0 || status[4] !== 1'b0)
      fail($sformatf("valid centre word %08h: STATUS %08h", good.center_freq, status));
    if (value[iw_regs_pkg::IrqCfgErr] !== 1'b0) fail("CFG_ERR raised by a valid apply");
  endtask

  // a disabled carrier's centre is not used, so it shows no plan error and raises no CFG_ERR
  task automatic run_cfg_err_disable();
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] cause;
    carrier_cfg_t good;
    carrier_cfg_t bad;

    bad   = cfg[0];
    good  = cfg[1];
    cause = 32'(1) << iw_regs_pkg::IrqCfgErr;
    apb_write(iw_regs_pkg::AddrIrqEnable, cause);
    write_shadow(0, good);
    apply_carrier(0);
    wait_clocks(ClocksPerSymbol);

    for (int k = 0; k < 2; k++) begin
      carrier_cfg_t off;
      off = k == 0 ? bad : good;
      off.enable = 1'b0;
      apb_write(iw_regs_pkg::AddrIrqStatus, '1);
      write_shadow(0, off);
      apply_carrier(0);
      wait_clocks(PlanClocks);
      read_status(0, status);
      apb_read(iw_regs_pkg::AddrIrqStatus, value);
      $display("MEASURED cfg_err_disable %s enabled %0d plan_error %0d cause %0d irq %0d",
               k == 0 ? "without_plan" : "with_plan", status[5], status[3],
               value[iw_regs_pkg::IrqCfgErr], irq);
      if (status[5] !== 1'b0 || status[3] !== 1'b0)
        fail($sformatf("disable %0d, centre word %08h: STATUS %08h", k, off.center_freq, status));
      if (value !== '0 || irq !== 1'b0)
        fail($sformatf(
             "disable %0d, centre word %08h: IRQ_STATUS %08h irq_o %b",
             k,
             off.center_freq,
             value,
             irq
             ));
      wait_clocks(ClocksPerSymbol);
    end
  endtask

  // every register at its address
  task automatic run_regs();
    logic [31:0] value;
    logic [31:0] shadow[int];
    logic [ApbAddrW-1:0] holes[] = '{
        12'h008,
        12'h00c,
        12'h01c,
        12'h020,
        12'h0fc,
        12'h13c,
        12'h164,
        12'h1fc,
        12'h23c,
        12'h464,
        12'h500,
        12'hffc
    };
    logic [31:0] status;
    longint start;

    wait_reset_done();

    // reset values
    for (int k = 0; k < int'(iw_regs_pkg::NumRegs); k++) begin
      apb_read(iw_regs_pkg::RegAddr[k], value);
      if (value !== iw_regs_pkg::RegReset[k])
        fail($sformatf(
             "%s at %03h reads %08h after reset, expected %08h",
             iw_regs_pkg::RegName[k],
             iw_regs_pkg::RegAddr[k],
             value,
             iw_regs_pkg::RegReset[k]
             ));
      shadow[k] = iw_regs_pkg::RegReset[k];
    end

    // unmapped addresses and read-only registers refuse
    foreach (holes[k]) begin
      apb_read(holes[k], value, 1'b1);
      apb_write(holes[k], $urandom, '1, 1'b1);
    end
    for (int k = 0; k < int'(iw_regs_pkg::NumRegs); k++) begin
      if (iw_regs_pkg::RegAccess[k] == iw_regs_pkg::AccRo)
        apb_write(iw_regs_pkg::RegAddr[k], $urandom | 32'h1, '1, 1'b1);
    end

    // read-write registers with byte strobes, ignoring low address bits
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < int'(iw_regs_pkg::NumRegs); k++) begin
        logic [31:0] data;
        logic [ 3:0] strb;
        if (iw_regs_pkg::RegAccess[k] != iw_regs_pkg::AccRw) continue;
        data = (round == 0) ? '1 : (round == 1) ? '0 : $urandom;
        strb = (round < 2) ? 4'hf : 4'($urandom);
        apb_write(iw_regs_pkg::RegAddr[k] | ApbAddrW'(round), data, strb);
        shadow[k] = strobe_merge(shadow[k], data, strb) & iw_regs_pkg::RegMask[k];
      end
      for (int k = 0; k < int'(iw_regs_pkg::NumRegs); k++) begin
        if (iw_regs_pkg::RegAccess[k] != iw_regs_pkg::AccRw) continue;
        apb_check(iw_regs_pkg::RegAddr[k], shadow[k], '1, iw_regs_pkg::RegName[k]);
      end
    end
    for (int k = 0; k < int'(iw_regs_pkg::NumRegs); k++) begin
      if (iw_regs_pkg::RegAccess[k] != iw_regs_pkg::AccRw) begin
        apb_check(iw_regs_pkg::RegAddr[k], iw_regs_pkg::RegReset[k], '1, {
                  iw_regs_pkg::RegName[k], " after refused writes"});
      end
    end

    // refused apply raises CFG_ERR
    for (int c = 0; c < NumCarriers; c++) write_shadow(c, '{default: '0, n_data: 8'd4});
    apb_write(iw_regs_pkg::AddrIrqStatus, '1);
    apb_write(iw_regs_pkg::AddrIrqEnable, 32'(1) << iw_regs_pkg::IrqCfgErr);
    apb_write(carrier_addr(0, iw_regs_pkg::OffNData), 32'd6);
    apb_write(carrier_addr(0, iw_regs_pkg::OffApply), 32'h1);
    wait_clocks(3);
    read_status(0, status);
    if (status[4] !== 1'b1 || status[19:16] !== 4'd0)
      fail($sformatf("apply with N_D 6 not refused (STATUS %08h)", status));
    apb_check(iw_regs_pkg::AddrIrqStatus, 32'(1) << iw_regs_pkg::IrqCfgErr, '1,
              "IRQ_STATUS after a refused apply");
    apb_check(iw_regs_pkg::AddrIrqPending, 32'(1) << iw_regs_pkg::IrqCfgErr, '1,
              "IRQ_PENDING after a refused apply");
    if (irq !== 1'b1) fail("irq_o low with a pending enabled cause");

    // w1c with zeros and with the strobe low
    apb_write(iw_regs_pkg::AddrIrqStatus, 32'h0);
    apb_write(iw_regs_pkg::AddrIrqStatus, '1, 4'he);
    apb_check(iw_regs_pkg::AddrIrqStatus, 32'(1) << iw_regs_pkg::IrqCfgErr, '1,
              "IRQ_STATUS after writes without effect");
    apb_write(iw_regs_pkg::AddrIrqStatus, 32'(1) << iw_regs_pkg::IrqCfgErr, 4'h1);
    apb_check(iw_regs_pkg::AddrIrqStatus, 32'h0, '1, "IRQ_STATUS after clear");
    wait_clocks(2);
    if (irq !== 1'b0) fail("irq_o high after the cause was cleared");

    // accepted apply, then one that waits for the hold-off
    apb_write(carrier_addr(0, iw_regs_pkg::OffNData), 32'd8);
    apb_write(carrier_addr(0, iw_regs_pkg::OffApply), 32'h1);
    start = clocks;
    wait_clocks(3);
    read_status(0, status);
    if (status[4] !== 1'b0 || status[19:16] !== 4'd1)
      fail($sformatf("apply with N_D 8 not carried out (STATUS %08h)", status));
    apb_write(carrier_addr(0, iw_regs_pkg::OffApply), 32'h1);
    apb_check(carrier_addr(0, iw_regs_pkg::OffApply), 32'h1, 32'h1, "APPLY while it waits");
    do begin
      read_status(0, status);
    end while (status[19:16] == 4'd1 && clocks - start < 2 * ClocksPerSymbol);
    $display("MEASURED apply_holdoff_clocks %0d", clocks - start);
    if (status[19:16] !== 4'd2) fail("waiting apply never carried out");
    else if (clocks - start < longint'(ClocksPerSymbol) || clocks - start > longint'(ClocksPerSymbol) + 16)
      fail($sformatf(
           "second apply %0d clocks after the first, hold-off is %0d",
           clocks - start,
           ClocksPerSymbol
           ));
    apb_check(carrier_addr(0, iw_regs_pkg::OffApply), 32'h0, '1, "APPLY after it was carried out");
    for (int c = 1; c < NumCarriers; c++) begin
      read_status(c, status);
      if (status[19:16] !== 4'd0) fail($sformatf("carrier %0d epoch moved with carrier 0", c));
    end
  endtask

  // main sequence
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "stream";
    if (!$value$plusargs("drain=%d", drain_clocks)) drain_clocks = 2 * ClocksPerSymbol;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    apb_idle();
    for (int c = 0; c < NumCarriers; c++) n_data[c] = DataIdxW'(MinDataSymbols);

    if (test_name != "regs") load_case();
    watchdog = adc_lines + longint'(drain_clocks) + longint'(SetupClocks);
    if (test_name == "regs") watchdog = 40 * ClocksPerSymbol;
    if (test_name == "cfg_err" || test_name == "cfg_err_disable") watchdog = 40 * ClocksPerSymbol;
    if (test_name == "reset") watchdog += 2 * longint'(SetupClocks);

    #1ns rst_ni = 1'b0;
    wait_clocks(ResetClocks);
    if (test_name != "reset") release_reset();

    case (test_name)
      "stream": begin
        wait_reset_done();
        run_stream();
      end
      "restart": begin
        wait_reset_done();
        run_restart();
      end
      "restart_clock": begin
        wait_reset_done();
        run_restart_clock();
      end
      "fft_drop": begin
        wait_reset_done();
        run_fft_drop();
      end
      "cfg_err": begin
        wait_reset_done();
        run_cfg_err();
      end
      "cfg_err_disable": begin
        wait_reset_done();
        run_cfg_err_disable();
      end
      "reset": run_reset();
      "regs":  run_regs();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    wait_clocks(4);
    if (axis_fd != 0) $fclose(axis_fd);
    $display("MEASURED sim_clocks %0d", clocks);
    $display("MEASURED assertion_errors %0d", errors + u_check.errors);
    if (errors + u_check.errors == 0) begin
      $display("RESULT tb %s PASS", test_name);
      $finish;
    end else begin
      $display("RESULT tb %s FAIL %0d errors", test_name, errors + u_check.errors);
      $fatal(1, "test failed");
    end
  end

endmodule
