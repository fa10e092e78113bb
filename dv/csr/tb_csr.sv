`timescale 1ns / 1ps

module tb_csr;
  import iw_pkg::*;
  import iw_regs_pkg::*;

  localparam int unsigned WatchdogClocks = 400_000;
  localparam int unsigned Holdoff = ClocksPerSymbol;

  logic clk = 1'b0;
  logic ext_rst_n = 1'b1;
  logic rst_n;

  logic [ApbAddrW-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbDataW-1:0] pwdata = '0;
  logic [ApbDataW/8-1:0] pstrb = '0;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;

  carrier_cfg_t [NumCarriers-1:0] cfg;
  logic [NumCarriers-1:0] restart;
  epoch_t [NumCarriers-1:0] epoch;
  fe_plan_t [NumCarriers-1:0] plan = '0;
  sync_status_t [NumCarriers-1:0] sync_status = '0;
  logic [NumCarriers-1:0][NoiseW-1:0] noise_var = '0;
  logic [QueueLevelW-1:0] job_queue_max = '0;
  carrier_evt_t [NumCarriers-1:0] events = '0;
  logic [NumCarriers-1:0] gap_set;
  logic irq;

  int errors = 0;
  int group_errors = 0;
  longint unsigned cycle = 0;
  longint unsigned restart_cycle[NumCarriers][$];
  longint unsigned gap_cycle[NumCarriers][$];

  always #6.5 clk = ~clk;

  iw_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(ext_rst_n),
      .rst_no(rst_n)
  );

  iw_csr u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (3'b000),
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

  // small counter for the saturation check
  logic sat_clear = 1'b0;
  logic [7:0] sat_inc = '0;
  logic [3:0] sat_count;

  iw_csr_counter #(
      .Width(4),
      .IncW (8)
  ) u_sat_counter (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(sat_clear),
      .inc_i  (sat_inc),
      .count_o(sat_count)
  );

  // clock count, restart and gap logs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogClocks) begin
      $display("RESULT test-csr FAIL watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    if (rst_n) begin
      for (int c = 0; c < NumCarriers; c++) begin
        if (restart[c]) restart_cycle[c].push_back(cycle);
        if (gap_set[c]) gap_cycle[c].push_back(cycle);
      end
    end
  end

  // the response changes only at a clock edge or when the reset is asserted
  realtime last_edge = 0;
  longint unsigned response_changes = 0;

  always @(posedge clk) last_edge = $realtime;

  always @(prdata or pslverr or pready) begin
    response_changes++;
    if (rst_n && ($realtime != last_edge)) begin
      $display("ERROR at %0t: APB response changed between clock edges", $realtime);
      errors++;
    end
  end

  // apb protocol seen from outside; pready is low during the internal reset and the clock after
  // it, and the first edge is skipped because a flop that starts in reset sees no reset edge
  logic rst_n_q = 1'b0;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (cycle > 0 && pready != (rst_n && rst_n_q)) begin
      $display("ERROR at cycle %0d: pready %0d with the internal reset %0s", cycle, pready,
               !rst_n ? "asserted" : (!rst_n_q ? "ended at this edge" : "ended before"));
      errors++;
    end
  end

  function automatic void fail(string text);
    $display("ERROR at cycle %0d: %s", cycle, text);
    errors++;
    group_errors++;
  endfunction

  function automatic void check(logic ok, string text);
    if (!ok) fail(text);
  endfunction

  function automatic void group_result(string name);
    $display("RESULT csr-%s %s", name, (group_errors == 0) ? "PASS" : "FAIL");
    group_errors = 0;
  endfunction

  task automatic apb(input logic write, input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                     output int waits);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'b0000;
    #1;
    check(prdata == '0 && !pslverr, "response in the setup phase");
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #1;
    while (!pready) begin
      check(prdata == '0 && !pslverr, "response in a wait state");
      @(negedge clk);
      #1;
      waits++;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    check(prdata == '0 && !pslverr, "response not cleared after the transfer");
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // transfers back to back with psel held high, none may wait
  task automatic apb_burst(input logic write[$], input logic [ApbAddrW-1:0] addr[$],
                           input logic [31:0] data[$], output logic [31:0] rdata[$],
                           output logic err[$]);
    rdata.delete();
    err.delete();
    @(negedge clk);
    foreach (addr[k]) begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write[k];
      paddr = addr[k];
      pwdata = data[k];
      pstrb = write[k] ? 4'hf : 4'h0;
      #1;
      check(prdata == '0 && !pslverr, "response in a back-to-back setup phase");
      @(negedge clk);
      penable = 1'b1;
      #1;
      check(pready, "wait state in back-to-back transfers");
      rdata.push_back(prdata);
      err.push_back(pslverr);
      @(negedge clk);
    end
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write_reg(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hf, input logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    int waits;
    apb(1'b1, addr, data, strb, rdata, err, waits);
    check(err == expect_err, $sformatf(
          "write 0x%03x: pslverr %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic read_reg(input logic [ApbAddrW-1:0] addr, output logic [31:0] data,
                          input logic expect_err = 1'b0);
    logic err;
    int   waits;
    apb(1'b0, addr, '0, '0, data, err, waits);
    check(err == expect_err, $sformatf(
          "read 0x%03x: pslverr %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic expect_reg(input logic [ApbAddrW-1:0] addr, input logic [31:0] value,
                            input string what);
    logic [31:0] data;
    read_reg(addr, data);
    check(data == value, $sformatf(
          "%s: 0x%03x reads 0x%08x, expected 0x%08x", what, addr, data, value));
  endtask

  function automatic logic [ApbAddrW-1:0] caddr(int c, logic [ApbAddrW-1:0] offset);
    return CarrierBase + ApbAddrW'(c) * CarrierStride + offset;
  endfunction

  function automatic logic [31:0] reset_value(logic [ApbAddrW-1:0] addr);
    for (int r = 0; r < NumRegs; r++) begin
      if (RegAddr[r] == addr) return RegReset[r];
    end
    $fatal(1, "no register at 0x%03x", addr);
  endfunction

  task automatic pulse_event(int c, string name);
    @(negedge clk);
    case (name)
      "frame": events[c].frame_detected = 1'b1;
      "rfail": events[c].rsearch_fail = 1'b1;
      "lock":  events[c].lock_loss = 1'b1;
      "slip":  events[c].slip = 1'b1;
      "start": events[c].data_start = 1'b1;
      "req":   events[c].restart_req = 1'b1;
      "fft":   events[c].fft_drop = 1'b1;
      "fftdata": begin
        events[c].fft_drop = 1'b1;
        events[c].fft_drop_data = 1'b1;
      end
      "admit": events[c].out_admit = 1'b1;
      "drop":  events[c].out_drop = 1'b1;
      "deliv": events[c].delivered = 1'b1;
      default: $fatal(1, "event name");
    endcase
    @(negedge clk);
    events[c] = '0;
  endtask

  task automatic wait_clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  // the plan after a restart as the front-end chapter states it: zero for three clocks, then an
  // error
  task automatic plan_error_after_restart(int c);
    @(negedge clk);
    plan[c] = '0;
    wait_clocks(3);
    @(negedge clk);
    plan[c].error = 1'b1;
  endtask

  task automatic reset_block();
    @(negedge clk);
    ext_rst_n = 1'b0;
    wait_clocks(3);
    @(negedge clk);
    ext_rst_n = 1'b1;
    wait_clocks(3);
    foreach (restart_cycle[c]) restart_cycle[c].delete();
    foreach (gap_cycle[c]) gap_cycle[c].delete();
  endtask

  // reset values and decode of every register in the description
  task automatic test_reset_values();
    logic [31:0] data;
    logic err;
    int waits;
    bit mapped[int];
    for (int r = 0; r < NumRegs; r++) begin
      expect_reg(RegAddr[r], RegReset[r], RegName[r]);
      mapped[int'(RegAddr[r])] = 1'b1;
    end
    for (int a = 0; a < 4096; a += 4) begin
      if (!mapped.exists(a)) begin
        apb(1'b0, ApbAddrW'(a), '0, '0, data, err, waits);
        check(err, $sformatf("unmapped read 0x%03x without pslverr", a));
        check(data == '0, $sformatf("unmapped read 0x%03x returns data", a));
      end
    end
    group_result("reset-values");
  endtask

  // every writable field reachable, read-only refused, strobes
  task automatic test_access();
    logic [31:0] data;
    for (int r = 0; r < NumRegs; r++) begin
      if (RegAccess[r] == AccRw) begin
        write_reg(RegAddr[r], 32'hffff_ffff);
        expect_reg(RegAddr[r], RegMask[r], {RegName[r], " all ones"});
        write_reg(RegAddr[r], 32'h0);
        expect_reg(RegAddr[r], 32'h0, {RegName[r], " zero"});
        write_reg(RegAddr[r], 32'ha5c3_96e1);
        expect_reg(RegAddr[r], 32'ha5c3_96e1 & RegMask[r], {RegName[r], " pattern"});
        write_reg(RegAddr[r], 32'h0, 4'b0101);
        expect_reg(RegAddr[r], 32'ha500_9600 & RegMask[r], {RegName[r], " strobes"});
        write_reg(RegAddr[r], RegReset[r]);
      end else if (RegAccess[r] == AccRo) begin
        read_reg(RegAddr[r], data);
        write_reg(RegAddr[r], ~data, 4'hf, 1'b1);
        expect_reg(RegAddr[r], data, {RegName[r], " after refused write"});
      end
    end
    // a write with pslverr has no effect on the shadow
    write_reg(12'h0f0, 32'h1234_5678, 4'hf, 1'b1);
    write_reg(12'h700, 32'h1234_5678, 4'hf, 1'b1);
    for (int c = 0; c < NumCarriers; c++) begin
      expect_reg(caddr(c, OffCenterFreq), 32'h0, "center_freq after unmapped writes");
    end
    group_result("access");
  endtask

  // status inputs at their fields
  task automatic test_status();
    for (int c = 0; c < NumCarriers; c++) begin
      @(negedge clk);
      sync_status[c].state = SyncTrack;
      sync_status[c].frac_offset = -16'sd1234;
      sync_status[c].int_offset = -5'sd3;
      sync_status[c].freq_loop = 32'sh8123_4567;
      sync_status[c].time_loop = -16'sd2;
      noise_var[c] = 32'hcafe_0000 + 32'(c);
      plan[c] = '{
          ok: 1'b1,
          error: 1'b0,
          stage1: FiltBp,
          stage2: FiltHp,
          invert: 1'b1,
          nco_word: 32'h0bad_f00d
      };
      expect_reg(caddr(c, OffStatus), 32'h0000_1907 | (32'(epoch[c]) << 16), "status");
      expect_reg(caddr(c, OffFracOffset), 32'(-1234), "frac_offset");
      expect_reg(caddr(c, OffIntOffset), 32'(-3), "int_offset");
      expect_reg(caddr(c, OffFreqLoop), 32'h8123_4567, "freq_loop");
      expect_reg(caddr(c, OffTimeLoop), 32'hffff_fffe, "time_loop");
      expect_reg(caddr(c, OffNoiseVar), 32'hcafe_0000 + 32'(c), "noise_var");
      expect_reg(caddr(c, OffNcoWord), 32'h0bad_f00d, "nco_word");
      @(negedge clk);
      sync_status[c] = '0;
      plan[c] = '0;
      noise_var[c] = '0;
    end
    job_queue_max = 8'd37;
    expect_reg(AddrJobQueueMax, 32'd37, "job_queue_max");
    job_queue_max = '0;
    group_result("status");
  endtask

  // shadow, apply, restart and hold-off
  task automatic test_apply();
    logic [31:0] data;
    carrier_cfg_t cfg_before[NumCarriers];
    epoch_t epoch_before[NumCarriers];
    longint unsigned t0;
    longint unsigned spacing;
    int bad_nd[8] = '{0, 2, 5, 253, 254, 255, 1, 130};
    int good_nd[3] = '{4, 252, 100};
    for (int c = 0; c < NumCarriers; c++) begin
      cfg_before[c]   = cfg[c];
      epoch_before[c] = epoch[c];
    end

    // shadow writes leave the applied configuration alone
    write_reg(caddr(1, OffCtrl), 32'h1);
    write_reg(caddr(1, OffCenterFreq), 32'h1357_9bdf);
    write_reg(caddr(1, OffNData), 32'd40);
    write_reg(caddr(1, OffDetect), 32'h0009_1234);
    write_reg(caddr(1, OffLoop), 32'h0000_4321);
    write_reg(caddr(1, OffInterp), 32'h2);
    wait_clocks(2);
    check(cfg[1] == cfg_before[1], "shadow write changed cfg_o");
    check(restart_cycle[1].size() == 0, "shadow write restarted the carrier");

    // apply restarts only carrier 1, with the new values in the pulse clock
    fork
      write_reg(caddr(1, OffApply), 32'h1);
      begin
        @(posedge restart[1]);
        #1;
        check(
            cfg[1].enable && cfg[1].center_freq == 32'h1357_9bdf && cfg[1].n_data == 8'd40
              && cfg[1].det_threshold == 16'h1234 && cfg[1].fail_limit == 4'd9
              && cfg[1].freq_kp_shift == 4'd1 && cfg[1].freq_ki_shift == 4'd2
              && cfg[1].time_kp_shift == 4'd3 && cfg[1].time_ki_shift == 4'd4
              && cfg[1].interp_set == 2'd2,
            "cfg_o not new in the restart clock");
        check(epoch[1] == epoch_before[1] + 1'b1, "epoch not new in the restart clock");
        @(posedge clk);
        #1;
        check(!restart[1], "restart longer than one clock");
      end
    join
    wait_clocks(2);
    check(restart_cycle[1].size() == 1, "apply did not give exactly one restart");
    for (int c = 0; c < NumCarriers; c++) begin
      if (c != 1) begin
        check(
            restart_cycle[c].size() == 0 && cfg[c] == cfg_before[c] && epoch[c] == epoch_before[c],
            $sformatf("carrier %0d disturbed by the apply of carrier 1", c));
      end
    end
    expect_reg(caddr(1, OffStatus), 32'h20 | (32'(epoch[1]) << 16), "status after apply");

    // a second apply waits for the hold-off and reads as pending
    t0 = restart_cycle[1][0];
    write_reg(caddr(1, OffNData), 32'd8);
    write_reg(caddr(1, OffApply), 32'h1);
    expect_reg(caddr(1, OffApply), 32'h1, "apply pending");
    // restart request during the hold-off merges into the same restart
    pulse_event(1, "req");
    expect_reg(caddr(1, OffStatus), 32'h60 | (32'(epoch[1]) << 16), "restart pending");
    write_reg(caddr(1, OffApply), 32'h1);
    wait (restart_cycle[1].size() == 2);
    spacing = restart_cycle[1][1] - t0;
    $display("MEASURED csr restart spacing after apply during hold-off: %0d clocks", spacing);
    check(spacing == Holdoff, $sformatf("hold-off spacing %0d", spacing));
    #1;
    check(cfg[1].n_data == 8'd8, "waiting apply did not take the shadow");
    wait_clocks(Holdoff + 10);
    check(restart_cycle[1].size() == 2, "merged requests restarted twice");
    expect_reg(caddr(1, OffApply), 32'h0, "apply not pending");

    // restart request alone keeps the configuration and bumps the epoch
    epoch_before[1] = epoch[1];
    cfg_before[1]   = cfg[1];
    write_reg(caddr(1, OffNData), 32'd12);
    pulse_event(1, "req");
    wait_clocks(3);
    check(restart_cycle[1].size() == 3, "restart request ignored");
    check(cfg[1] == cfg_before[1], "restart request changed the configuration");
    check(epoch[1] == epoch_before[1] + 1'b1, "restart request did not bump the epoch");
    wait_clocks(Holdoff);

    // invalid N_D refused at apply
    foreach (bad_nd[i]) begin
      int nd;
      nd = bad_nd[i];
      cfg_before[2] = cfg[2];
      write_reg(caddr(2, OffNData), 32'(nd));
      write_reg(caddr(2, OffApply), 32'h1);
      wait_clocks(3);
      check(restart_cycle[2].size() == 0, $sformatf("N_D %0d applied", nd));
      check(cfg[2] == cfg_before[2], $sformatf("N_D %0d changed cfg_o", nd));
      read_reg(caddr(2, OffStatus), data);
      check(data[4], $sformatf("N_D %0d without nd_error", nd));
      read_reg(AddrIrqStatus, data);
      check(data[IrqCauseStride*2+IrqCfgErr], $sformatf("N_D %0d without cfg_err", nd));
      write_reg(AddrIrqStatus, 32'hffff_ffff);
    end
    foreach (good_nd[i]) begin
      int nd;
      nd = good_nd[i];
      write_reg(caddr(2, OffNData), 32'(nd));
      write_reg(caddr(2, OffApply), 32'h1);
      wait_clocks(3);
      check(cfg[2].n_data == 8'(nd), $sformatf("valid N_D %0d refused", nd));
      read_reg(caddr(2, OffStatus), data);
      check(!data[4], $sformatf("nd_error kept after valid N_D %0d", nd));
      wait_clocks(Holdoff);
    end
    check(restart_cycle[2].size() == 3, "valid N_D applies miscounted");

    // refused apply with a waiting restart request
    pulse_event(2, "req");
    wait_clocks(2);
    write_reg(caddr(2, OffNData), 32'd6);
    pulse_event(2, "req");
    write_reg(caddr(2, OffApply), 32'h1);
    wait (restart_cycle[2].size() == 5);
    #1;
    check(cfg[2].n_data == 8'd100, "refused apply changed cfg during restart request");
    read_reg(caddr(2, OffStatus), data);
    check(data[4], "refused apply with restart request did not set nd_error");
    write_reg(caddr(2, OffNData), 32'd100);
    write_reg(AddrIrqStatus, 32'hffff_ffff);

    // every restart of an enabled carrier whose new plan has an error raises cfg_err, a repeated
    // apply too
    write_reg(caddr(3, OffCtrl), 32'h1);
    wait_clocks(Holdoff);
    for (int k = 0; k < 2; k++) begin
      write_reg(caddr(3, OffApply), 32'h1);
      wait (restart[3]);
      plan_error_after_restart(3);
      wait_clocks(2);
      read_reg(AddrIrqStatus, data);
      check(data[IrqCauseStride*3+IrqCfgErr], $sformatf(
            "apply %0d with a plan error did not raise cfg_err", k));
      write_reg(AddrIrqStatus, 32'hffff_ffff);
      wait_clocks(2);
      read_reg(AddrIrqStatus, data);
      check(data == 0, "cfg_err raised again while plan error holds");
      wait_clocks(Holdoff);
    end

    // a plan error that appears without a restart is not a new plan
    @(negedge clk);
    plan[3] = '0;
    wait_clocks(2);
    @(negedge clk);
    plan[3].error = 1'b1;
    wait_clocks(2);
    read_reg(AddrIrqStatus, data);
    check(data == 0, "cfg_err without a restart");
    plan[3] = '0;

    // the center of a disabled carrier is not used, so an apply that disables it raises no cfg_err
    // even when its plan shows an error
    write_reg(caddr(3, OffCtrl), 32'h0);
    wait_clocks(Holdoff);
    write_reg(AddrIrqStatus, 32'hffff_ffff);
    write_reg(caddr(3, OffApply), 32'h1);
    wait (restart[3]);
    #1;
    check(!cfg[3].enable, "apply did not disable the carrier");
    plan_error_after_restart(3);
    wait_clocks(2);
    read_reg(AddrIrqStatus, data);
    check(data == 0, $sformatf("apply that disables the carrier raised IRQ_STATUS %08h", data));
    read_reg(caddr(3, OffStatus), data);
    check(data[4] == 1'b0, "nd_error after an apply that disables the carrier");
    plan[3] = '0;
    group_result("apply");
  endtask

  // counters, clear against increment, in-flight and discard
  task automatic test_counters();
    logic [31:0] data;
    longint unsigned t_leave;
    for (int c = 0; c < NumCarriers; c++) begin
      write_reg(caddr(c, OffCntClear), 32'hff);
    end
    for (int k = 0; k < 3; k++) pulse_event(0, "frame");
    for (int k = 0; k < 2; k++) pulse_event(0, "deliv");
    pulse_event(0, "drop");
    pulse_event(0, "fft");
    pulse_event(0, "fftdata");
    for (int k = 0; k < 4; k++) pulse_event(0, "slip");
    pulse_event(0, "lock");
    for (int k = 0; k < 5; k++) pulse_event(0, "rfail");
    expect_reg(caddr(0, OffCntFrames), 3, "frames");
    expect_reg(caddr(0, OffCntDelivered), 2, "delivered");
    expect_reg(caddr(0, OffCntOutDrop), 1, "out_drop");
    expect_reg(caddr(0, OffCntFftDrop), 2, "fft_drop");
    expect_reg(caddr(0, OffCntSlip), 4, "slip");
    expect_reg(caddr(0, OffCntLockLoss), 1, "lock_loss");
    expect_reg(caddr(0, OffCntRsearchFail), 5, "rsearch_fail");
    for (int c = 1; c < NumCarriers; c++) begin
      expect_reg(caddr(c, OffCntFrames), 0, "other carrier frames");
    end

    // clear in the clock of an increment keeps the increment
    fork
      write_reg(caddr(0, OffCntClear), 32'h1 << CntFrames);
      begin
        @(negedge clk);
        pulse_event(0, "frame");
      end
    join
    expect_reg(caddr(0, OffCntFrames), 1, "clear meeting increment");
    expect_reg(caddr(0, OffCntSlip), 4, "clear of another counter");
    write_reg(caddr(0, OffCntClear), 32'h0000_0020, 4'b0000);
    expect_reg(caddr(0, OffCntSlip), 4, "clear without strobe");

    // in flight, discard and gap_set
    write_reg(caddr(0, OffCntClear), 32'hff);
    foreach (gap_cycle[c]) gap_cycle[c].delete();
    for (int k = 0; k < 5; k++) pulse_event(0, "start");
    pulse_event(0, "admit");
    pulse_event(0, "drop");
    expect_reg(caddr(0, OffInFlight), 3, "in_flight");

    // a transform drop of the newest symbol flags its successor, after the two older ones left
    pulse_event(0, "fftdata");
    wait_clocks(2);
    check(gap_cycle[0].size() == 0, "gap_set before the older symbols left");
    expect_reg(caddr(0, OffInFlight), 2, "in_flight after fft drop");
    pulse_event(0, "admit");
    wait_clocks(2);
    check(gap_cycle[0].size() == 0, "gap_set after one older symbol");
    @(negedge clk);
    t_leave = cycle;
    events[0].out_drop = 1'b1;
    @(negedge clk);
    events[0] = '0;
    wait_clocks(2);
    check(gap_cycle[0].size() == 1, "fft_drop_data without gap_set");
    if (gap_cycle[0].size() == 1) begin
      check(gap_cycle[0][0] == t_leave + 1, "gap_set not one clock after the last older symbol");
    end

    // with nothing older in flight the flag is sent at once
    pulse_event(0, "start");
    pulse_event(0, "fftdata");
    wait_clocks(2);
    check(gap_cycle[0].size() == 2, "fft_drop_data with nothing older without gap_set");

    // two drops in flight flag their own successors
    foreach (gap_cycle[c]) gap_cycle[c].delete();
    pulse_event(0, "start");
    pulse_event(0, "start");
    pulse_event(0, "fftdata");
    pulse_event(0, "start");
    pulse_event(0, "start");
    pulse_event(0, "fftdata");
    expect_reg(caddr(0, OffInFlight), 2, "in_flight after two fft drops");
    pulse_event(0, "admit");
    wait_clocks(2);
    check(gap_cycle[0].size() == 1, "first drop's successor not flagged");
    pulse_event(0, "admit");
    wait_clocks(2);
    check(gap_cycle[0].size() == 2, "second drop's successor not flagged");
    expect_reg(caddr(0, OffInFlight), 0, "in_flight after two drops");

    // a drop behind eight older symbols is kept at the eighth place
    foreach (gap_cycle[c]) gap_cycle[c].delete();
    for (int k = 0; k < 9; k++) pulse_event(0, "start");
    pulse_event(0, "fftdata");
    for (int k = 0; k < 6; k++) pulse_event(0, "admit");
    wait_clocks(2);
    check(gap_cycle[0].size() == 0, "gap_set before the eighth place");
    pulse_event(0, "admit");
    wait_clocks(2);
    check(gap_cycle[0].size() == 1, "gap_set not at the eighth place");
    pulse_event(0, "admit");
    expect_reg(caddr(0, OffInFlight), 0, "in_flight after the far drop");
    gap_cycle[0].delete();
    gap_cycle[0].push_back(0);
    pulse_event(0, "start");
    pulse_event(0, "start");
    @(negedge clk);
    events[0].data_start = 1'b1;
    events[0].out_admit  = 1'b1;
    @(negedge clk);
    events[0] = '0;
    expect_reg(caddr(0, OffInFlight), 2, "start and admit together");
    pulse_event(0, "req");
    wait_clocks(3);
    check(gap_cycle[0].size() == 2, "discarding restart without gap_set");
    check(gap_cycle[0][1] == restart_cycle[0][$] + 1, "gap_set not one clock after restart");
    expect_reg(caddr(0, OffInFlight), 0, "in_flight after restart");
    expect_reg(caddr(0, OffCntDiscard), 2, "discard");
    wait_clocks(Holdoff);
    pulse_event(0, "req");
    wait_clocks(3);
    check(gap_cycle[0].size() == 2, "gap_set on a restart with nothing in flight");
    expect_reg(caddr(0, OffCntDiscard), 2, "discard after empty restart");
    pulse_event(0, "admit");
    expect_reg(caddr(0, OffInFlight), 0, "in_flight below zero");
    // events in the restart clock belong to the old epoch and are counted in the discard
    write_reg(caddr(0, OffCntClear), 32'h1 << CntDiscard);
    wait_clocks(Holdoff);
    for (int k = 0; k < 2; k++) pulse_event(0, "start");
    foreach (gap_cycle[c]) gap_cycle[c].delete();
    @(negedge clk);
    events[0].restart_req = 1'b1;
    @(negedge clk);
    events[0] = '0;
    events[0].data_start = 1'b1;
    #1;
    check(restart[0], "restart clock not met");
    @(negedge clk);
    events[0] = '0;
    events[0].data_start = 1'b1;
    @(negedge clk);
    events[0] = '0;
    wait_clocks(2);
    expect_reg(caddr(0, OffCntDiscard), 3, "events of the restart clock in the discard");
    expect_reg(caddr(0, OffInFlight), 1, "in_flight after the restart clock");
    check(gap_cycle[0].size() == 1, "discarding restart without gap_set");
    pulse_event(0, "admit");
    wait_clocks(Holdoff);
    write_reg(caddr(0, OffCntClear), 32'h1 << CntDiscard);
    for (int k = 0; k < 3; k++) pulse_event(0, "start");
    wait_clocks(Holdoff);
    // discard addition meeting its clear
    // the restart pulse follows its request by one clock, so the request is given in the
    // setup phase of the clear
    fork
      write_reg(caddr(0, OffCntClear), 32'h1 << CntDiscard);
      begin
        pulse_event(0, "req");
        #1;
        check(restart[0] && psel && penable, "discard addition does not meet the clear");
      end
    join
    wait_clocks(3);
    expect_reg(caddr(0, OffCntDiscard), 3, "discard after clear");

    // saturation
    @(negedge clk);
    sat_inc = 8'd5;
    wait_clocks(5);
    @(negedge clk);
    sat_inc = 8'd0;
    #1;
    check(sat_count == 4'hf, $sformatf("counter did not saturate, %0d", sat_count));
    @(negedge clk);
    sat_clear = 1'b1;
    sat_inc   = 8'd1;
    @(negedge clk);
    sat_clear = 1'b0;
    sat_inc   = 8'd0;
    #1;
    check(sat_count == 4'd1, "small counter clear meeting increment");
    group_result("counters");
  endtask

  // write-one-to-clear interrupts
  task automatic test_irq();
    logic [31:0] data;
    write_reg(AddrIrqStatus, 32'hffff_ffff);
    write_reg(AddrIrqEnable, 32'h0);
    pulse_event(3, "lock");
    pulse_event(2, "drop");
    pulse_event(1, "fft");
    pulse_event(0, "frame");
    pulse_event(0, "rfail");
    expect_reg(AddrIrqStatus,
               (32'h1 << (24 + IrqLockLoss)) | (32'h1 << (16 + IrqOutDrop))
               | (32'h1 << (8 + IrqFftDrop)) | (32'h1 << IrqFrame) | (32'h1 << IrqRsearchFail),
               "irq_status");
    wait_clocks(2);
    check(!irq, "irq_o with nothing enabled");
    write_reg(AddrIrqEnable, 32'h1 << (16 + IrqOutDrop));
    wait_clocks(1);
    #1;
    check(irq, "irq_o not raised by an enabled cause");
    expect_reg(AddrIrqPending, 32'h1 << (16 + IrqOutDrop), "irq_pending");
    write_reg(AddrIrqStatus, 32'h1 << (16 + IrqOutDrop));
    wait_clocks(1);
    #1;
    check(!irq, "irq_o after clear");
    // set meeting clear
    fork
      write_reg(AddrIrqStatus, 32'h1 << (16 + IrqOutDrop));
      begin
        @(negedge clk);
        pulse_event(2, "drop");
      end
    join
    read_reg(AddrIrqStatus, data);
    check(data[16+IrqOutDrop], "set lost against clear");
    wait_clocks(1);
    #1;
    check(irq, "irq_o after set meeting clear");
    write_reg(AddrIrqStatus, 32'hffff_ffff, 4'b1011);
    read_reg(AddrIrqStatus, data);
    check(data == (32'h1 << (16 + IrqOutDrop)), "strobed w1c");
    write_reg(AddrIrqStatus, 32'hffff_ffff);
    expect_reg(AddrIrqStatus, 0, "all cleared");
    write_reg(AddrIrqEnable, 32'h0);
    group_result("irq");
  endtask

  // response timing: sampled at the end of the setup phase, shown in the access phase only
  task automatic test_timing();
    logic [31:0] data;
    logic [31:0] first;
    logic write[$];
    logic [ApbAddrW-1:0] addr[$];
    logic [31:0] wdata[$];
    logic [31:0] rdata[$];
    logic err[$];

    // back to back: a read sees the write before it, and an error does not reach the next transfer
    write = '{1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0};
    addr = '{
        caddr(2, OffCenterFreq),
        caddr(2, OffCenterFreq),
        12'h0f0,
        AddrId,
        AddrId,
        AddrId,
        caddr(2, OffCenterFreq),
        caddr(2, OffCenterFreq),
        12'h7fc
    };
    wdata = '{32'h1357_2468, '0, '0, '0, 32'h0, '0, 32'h0, '0, '0};
    apb_burst(write, addr, wdata, rdata, err);
    check(!err[0], "back-to-back write got pslverr");
    check(!err[1] && rdata[1] == 32'h1357_2468, $sformatf(
          "read right after a write gave 0x%08x, pslverr %0d", rdata[1], err[1]));
    check(err[2] && rdata[2] == '0, "back-to-back unmapped read");
    check(!err[3] && rdata[3] == RegReset[0], "read after an error");
    check(err[4], "back-to-back write to a read-only register without pslverr");
    check(!err[5] && rdata[5] == RegReset[0], "read after a refused write");
    check(!err[6], "back-to-back write after a read got pslverr");
    check(!err[7] && rdata[7] == '0, "read after the second write");
    check(err[8] && rdata[8] == '0, "unmapped read at the end of a burst");

    // a status input is read as it was at the edge that ends the setup phase
    @(negedge clk);
    noise_var[1] = 32'h1111_1111;
    fork
      read_reg(caddr(1, OffNoiseVar), data);
      begin
        @(negedge clk);
        @(negedge clk);
        noise_var[1] = 32'h2222_2222;
      end
    join
    check(data == 32'h1111_1111, $sformatf("status changed in the access phase read as 0x%08x", data
          ));
    fork
      read_reg(caddr(1, OffNoiseVar), data);
      begin
        @(negedge clk);
        #2;
        noise_var[1] = 32'h3333_3333;
      end
    join
    check(data == 32'h3333_3333, $sformatf("status changed in the setup phase read as 0x%08x", data
          ));
    noise_var[1] = '0;

    // counter events around a read: only those before the setup clock are in the value
    write_reg(caddr(1, OffCntClear), 32'hff);
    @(negedge clk);
    events[1].slip = 1'b1;
    fork
      read_reg(caddr(1, OffCntSlip), data);
      begin
        @(negedge clk);
        events[1].slip = 1'b0;
      end
    join
    check(data == 1, $sformatf("event of the clock before the setup phase: count %0d", data));
    fork
      read_reg(caddr(1, OffCntSlip), data);
      begin
        pulse_event(1, "slip");
      end
    join
    check(data == 1, $sformatf("event of the setup clock read at once: count %0d", data));
    fork
      read_reg(caddr(1, OffCntSlip), data);
      begin
        @(negedge clk);
        pulse_event(1, "slip");
      end
    join
    check(data == 2, $sformatf("event of the access clock read at once: count %0d", data));
    expect_reg(caddr(1, OffCntSlip), 3, "events around reads");

    // reads have no side effect
    expect_reg(caddr(1, OffCntSlip), 3, "second read of a counter");
    write_reg(AddrIrqStatus, 32'hffff_ffff);
    pulse_event(1, "lock");
    read_reg(AddrIrqStatus, first);
    expect_reg(AddrIrqStatus, first, "second read of IRQ_STATUS");
    check(first == (32'h1 << (IrqCauseStride + IrqLockLoss)), $sformatf(
          "IRQ_STATUS 0x%08x after one cause", first));

    // a clear takes the events up to its setup clock and keeps those of its access clock
    fork
      write_reg(caddr(1, OffCntClear), 32'h1 << CntSlip);
      begin
        pulse_event(1, "slip");
      end
    join
    expect_reg(caddr(1, OffCntSlip), 0, "event of the setup clock of a clear");
    fork
      write_reg(caddr(1, OffCntClear), 32'h1 << CntSlip);
      begin
        @(negedge clk);
        pulse_event(1, "slip");
      end
    join
    expect_reg(caddr(1, OffCntSlip), 1, "event of the access clock of a clear");
    fork
      write_reg(AddrIrqStatus, first);
      begin
        pulse_event(1, "lock");
      end
    join
    expect_reg(AddrIrqStatus, 0, "cause of the setup clock of a W1C write");
    fork
      write_reg(AddrIrqStatus, first);
      begin
        @(negedge clk);
        pulse_event(1, "lock");
      end
    join
    expect_reg(AddrIrqStatus, first, "cause of the access clock of a W1C write");
    write_reg(AddrIrqStatus, 32'hffff_ffff);
    write_reg(caddr(1, OffCntClear), 32'hff);
    group_result("timing");
  endtask

  // reset in mid-traffic and an access in the first cycle after reset
  task automatic test_reset();
    logic [31:0] data;
    logic err;
    int waits;
    foreach (restart_cycle[c]) restart_cycle[c].delete();
    write_reg(caddr(3, OffCenterFreq), 32'h5555_aaaa);
    // reset asserted during an access: the access waits and completes after release
    fork
      apb(1'b1, caddr(3, OffCenterFreq), 32'h0f0f_0f0f, 4'hf, data, err, waits);
      begin
        @(negedge clk);
        ext_rst_n = 1'b0;
        wait_clocks(4);
        @(negedge clk);
        ext_rst_n = 1'b1;
      end
    join
    $display("MEASURED csr wait states of a write across reset: %0d", waits);
    check(waits >= 2, "write across reset did not wait");
    check(!err, "write across reset got pslverr");
    expect_reg(caddr(3, OffCenterFreq), 32'h0f0f_0f0f, "write across reset lost");
    expect_reg(caddr(3, OffCtrl), 32'h0, "ctrl after reset");

    // reset asserted in the access phase of a read: the word is sampled again after the reset
    write_reg(caddr(2, OffCenterFreq), 32'h2468_ace0);
    fork
      apb(1'b0, caddr(2, OffCenterFreq), '0, '0, data, err, waits);
      begin
        @(negedge clk);
        @(negedge clk);
        ext_rst_n = 1'b0;
        wait_clocks(4);
        @(negedge clk);
        ext_rst_n = 1'b1;
      end
    join
    $display("MEASURED csr wait states of a read across reset: %0d", waits);
    check(waits >= 2, "read across reset did not wait");
    check(!err && data == 32'h0, $sformatf("read across reset gave 0x%08x, pslverr %0d", data, err
          ));
    fork
      apb(1'b0, 12'h0f4, '0, '0, data, err, waits);
      begin
        @(negedge clk);
        @(negedge clk);
        ext_rst_n = 1'b0;
        wait_clocks(4);
        @(negedge clk);
        ext_rst_n = 1'b1;
      end
    join
    check(err && data == '0, "unmapped read across reset without pslverr");

    // access started in the first cycle after rst_ni rises
    @(negedge clk);
    ext_rst_n = 1'b0;
    wait_clocks(3);
    fork
      begin
        @(negedge clk);
        ext_rst_n = 1'b1;
      end
      apb(1'b1, caddr(0, OffNData), 32'd20, 4'hf, data, err, waits);
    join
    $display("MEASURED csr wait states of a write in the first cycle after reset: %0d", waits);
    check(!err, "first-cycle write got pslverr");
    expect_reg(caddr(0, OffNData), 32'd20, "first-cycle write lost");
    @(negedge clk);
    ext_rst_n = 1'b0;
    wait_clocks(3);
    fork
      begin
        @(negedge clk);
        ext_rst_n = 1'b1;
      end
      apb(1'b0, AddrId, '0, '0, data, err, waits);
    join
    check(!err && data == RegReset[0], $sformatf("first-cycle read gave 0x%08x", data));

    // access phase in the first clock after the internal reset ends: one wait state
    for (int k = 0; k < 4; k++) begin
      logic write;
      int   expected;
      write = (k % 2 == 0);
      expected = (k < 2) ? 1 : 0;
      @(negedge clk);
      ext_rst_n = 1'b0;
      wait_clocks(3);
      @(negedge clk);
      ext_rst_n = 1'b1;
      if (k >= 2) @(negedge clk);
      fork
        apb(write, caddr(1, OffNData), 32'd28, 4'hf, data, err, waits);
        begin
          @(posedge rst_n);
          check((k < 2) ? (psel && !penable) : !psel, $sformatf(
                "case %0d: bus not in the intended phase when the reset ends", k));
        end
      join
      $display(
          "MEASURED csr wait states of a %0s, access phase in clock %0d after the reset ends: %0d",
          write ? "write" : "read", (k < 2) ? 1 : 2, waits);
      check(waits == expected, $sformatf(
            "case %0d: %0d wait states, expected %0d", k, waits, expected));
      check(!err, $sformatf("case %0d: pslverr", k));
      if (write) begin
        expect_reg(caddr(1, OffNData), 32'd28, "write just after the reset lost");
      end else begin
        check(data == reset_value(caddr(1, OffNData)), $sformatf(
              "read just after the reset gave 0x%08x", data));
      end
    end
    check(restart_cycle[0].size() == 0, "reset produced a restart");
    group_result("reset");
  endtask

  // random shadow traffic against a register model
  task automatic test_random(int count);
    logic [31:0] model[int];
    int rw_index[$];
    for (int r = 0; r < NumRegs; r++) begin
      if (RegAccess[r] == AccRw) begin
        rw_index.push_back(r);
        model[r] = RegReset[r];
      end
    end
    reset_block();
    for (int n = 0; n < count; n++) begin
      int r;
      logic [31:0] value;
      logic [3:0] strb;
      logic [31:0] mask;
      r = rw_index[$urandom_range(rw_index.size()-1)];
      if ($urandom_range(1)) begin
        value = $urandom;
        strb  = 4'($urandom);
        for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
        write_reg(RegAddr[r], value, strb);
        model[r] = ((model[r] & ~mask) | (value & mask)) & RegMask[r];
      end else begin
        expect_reg(RegAddr[r], model[r], {"random ", RegName[r]});
      end
    end
    group_result("random");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // a reset edge before the first clock, so that a synchronizer that starts high is cleared
    #1;
    ext_rst_n = 1'b0;
    reset_block();
    check(!pready || rst_n, "pready");
    test_reset_values();
    test_access();
    test_status();
    reset_block();
    test_apply();
    test_counters();
    test_irq();
    test_timing();
    test_reset();
    test_random(600);
    $display("MEASURED csr registers in the description: %0d", NumRegs);
    $display("MEASURED csr response changes watched: %0d", response_changes);
    check(response_changes > 1000, "too few response changes watched");
    if (errors == 0) begin
      $display("RESULT test-csr PASS");
    end else begin
      $display("RESULT test-csr FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
