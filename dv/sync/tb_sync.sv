module tb_sync;
  import iw_pkg::*;

  localparam int unsigned MaxTrials = 128;
  localparam int unsigned Idle = 64;
  localparam int unsigned LatencyClocks = 36;
  localparam int unsigned DetectLead = 40;
  localparam real TimingTol = 64.0;
  localparam int CutTol = 4;
  localparam real Pi = 3.14159265358979;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  mux_sample_t sample_i;
  carrier_cfg_t [NumCarriers-1:0] cfg_i;
  fe_plan_t [NumCarriers-1:0] plan_i;
  logic [NumCarriers-1:0] restart_i;
  epoch_t [NumCarriers-1:0] epoch_i;
  bin_t bin_i;
  track_meas_t meas_i;
  sym_sample_t sym_o;
  bin_shift_t [NumCarriers-1:0] bin_shift_o;
  rsearch_t rsearch_o;
  sync_status_t [NumCarriers-1:0] status_o;
  logic [NumCarriers-1:0] frame_detected_o, rsearch_fail_o, lock_loss_o, slip_o;
  logic [NumCarriers-1:0] data_start_o, restart_req_o;

  iw_sync dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sample_i        (sample_i),
      .cfg_i           (cfg_i),
      .plan_i          (plan_i),
      .restart_i       (restart_i),
      .epoch_i         (epoch_i),
      .bin_i           (bin_i),
      .meas_i          (meas_i),
      .sym_o           (sym_o),
      .bin_shift_o     (bin_shift_o),
      .rsearch_o       (rsearch_o),
      .status_o        (status_o),
      .frame_detected_o(frame_detected_o),
      .rsearch_fail_o  (rsearch_fail_o),
      .lock_loss_o     (lock_loss_o),
      .slip_o          (slip_o),
      .data_start_o    (data_start_o),
      .restart_req_o   (restart_req_o)
  );

  always #5 clk_i = ~clk_i;

  // trial table
  int trial_count;
  int first_clock[MaxTrials][NumCarriers];
  int samples[MaxTrials][NumCarriers];
  int s_start[MaxTrials][NumCarriers];
  real cfo[MaxTrials][NumCarriers];
  int n_data[MaxTrials][NumCarriers];
  longint seed[MaxTrials][NumCarriers];
  int fail_limit[MaxTrials][NumCarriers];
  int withhold[MaxTrials][NumCarriers];
  real offset_tol[MaxTrials][NumCarriers];
  string mode;
  int errors = 0;

  // a second run without the reference measurements has no slips, and its centres must match
  int hold_meas = 0;
  int centre_fd = 0;

  // cut plateau: R window of the expected detection and lateness of the cut run, from the stimulus
  int expect_r_start[MaxTrials][NumCarriers];
  int cut_late[MaxTrials][NumCarriers];

  task automatic load_expect(string path);
    int fd, index, carrier, start, late, first, got;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      got = $fscanf(fd, "%d %d %d %d %d\n", index, carrier, start, late, first);
      if (got != 5) begin
        if (got > 0) $fatal(1, "unparsed line in %s", path);
        break;
      end
      expect_r_start[index][carrier] = start;
      cut_late[index][carrier] = late;
    end
    $fclose(fd);
  endtask

  // checks in track: case and first frame of each carrier, from the stimulus
  int check_case [MaxTrials][NumCarriers];
  int check_frame[MaxTrials][NumCarriers];

  task automatic load_checks(string path);
    int fd, index, carrier, kind, frame, got;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      got = $fscanf(fd, "%d %d %d %d\n", index, carrier, kind, frame);
      if (got != 4) begin
        if (got > 0) $fatal(1, "unparsed line in %s", path);
        break;
      end
      check_case[index][carrier]  = kind;
      check_frame[index][carrier] = frame;
    end
    $fclose(fd);
  endtask

  task automatic load_trials(string path);
    int fd, index, carrier, clock, count, start, q, nd, got, limit, held;
    real offset, frac, tol;
    longint sd;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    trial_count = 0;
    while (!$feof(
        fd
    )) begin
      got = $fscanf(
          fd,
          "%d %d %d %d %d %f %f %d %d %d %d %d %f\n",
          index,
          carrier,
          clock,
          count,
          start,
          offset,
          frac,
          q,
          nd,
          sd,
          limit,
          held,
          tol
      );
      if (got != 13) begin
        if (got > 0) $fatal(1, "unparsed line in %s", path);
        break;
      end
      first_clock[index][carrier] = clock;
      samples[index][carrier] = count;
      s_start[index][carrier] = start;
      cfo[index][carrier] = offset;
      n_data[index][carrier] = nd;
      seed[index][carrier] = sd;
      fail_limit[index][carrier] = limit;
      withhold[index][carrier] = held;
      offset_tol[index][carrier] = tol;
      if (index + 1 > trial_count) trial_count = index + 1;
    end
    $fclose(fd);
  endtask

  // fft for the bin tap
  function automatic void fft(ref real re[FftN], ref real im[FftN]);
    int j = 0;
    for (int i = 1; i < FftN; i++) begin
      int bit_ = FftN >> 1;
      while (j & bit_) begin
        j ^= bit_;
        bit_ >>= 1;
      end
      j |= bit_;
      if (i < j) begin
        real t;
        t = re[i];
        re[i] = re[j];
        re[j] = t;
        t = im[i];
        im[i] = im[j];
        im[j] = t;
      end
    end
    for (int len = 2; len <= FftN; len <<= 1) begin
      real ang = -2.0 * Pi / len;
      for (int i = 0; i < FftN; i += len) begin
        for (int k = 0; k < len / 2; k++) begin
          real wr = $cos(ang * k), wi = $sin(ang * k);
          real ur = re[i+k], ui = im[i+k];
          real vr = re[i+k+len/2] * wr - im[i+k+len/2] * wi;
          real vi = re[i+k+len/2] * wi + im[i+k+len/2] * wr;
          re[i+k] = ur + vr;
          im[i+k] = ui + vi;
          re[i+k+len/2] = ur - vr;
          im[i+k+len/2] = ui - vi;
        end
      end
    end
  endfunction

  function automatic logic signed [15:0] sat16(real x);
    real r = (x >= 0.0) ? $floor(x + 0.5) : -$floor(-x + 0.5);
    if (r > 32767.0) return 16'sd32767;
    if (r < -32768.0) return -16'sd32768;
    return 16'($rtoi(r));
  endfunction

  // bin streams waiting for the tap
  typedef struct {
    int carrier;
    tag_t tag;
    cplx_t values[NumBinsOut];
  } stream_t;
  stream_t pending[$];

  // per-carrier capture
  real cap_re[NumCarriers][FftN], cap_im[NumCarriers][FftN];
  real in_re[NumCarriers][FftN], in_im[NumCarriers][FftN];
  int cap_count[NumCarriers];
  bit open_symbol[NumCarriers];
  int cur_trial;
  longint clock_count = 0;
  int trial_clock;
  int in_count[NumCarriers];
  int arrive_n[4096];
  int r_start[NumCarriers];
  int detect_seen[NumCarriers];
  int result_seen[NumCarriers];
  int result_pass[NumCarriers];
  int result_shift[NumCarriers];
  int symbol_log[NumCarriers][$];
  int data_starts[NumCarriers];
  int s_checks[NumCarriers];
  real slope_err[NumCarriers];
  real mag_err[NumCarriers];
  int frames_seen[NumCarriers];
  int slips_seen[NumCarriers];
  int slip_kinds[NumCarriers];
  int win_jumps[NumCarriers];
  int loop_jumps[NumCarriers];
  int last_win[NumCarriers];
  int ref_meas_due[NumCarriers];
  int ref_meas_wait[NumCarriers];
  int settle_jumps[NumCarriers];
  int fail_pulses[NumCarriers];
  int restart_reqs[NumCarriers];
  int reqs_with_fail[NumCarriers];
  int results_seen[NumCarriers];
  int lock_losses[NumCarriers];
  int reqs_with_loss[NumCarriers];
  int s_frames[NumCarriers];
  int fails_at_loss[NumCarriers];
  int loss_with_fail[NumCarriers];
  int loss_frame[NumCarriers];

  // slip at the start of an S, against the centres that the correlator finds
  int corr_rows[NumCarriers];
  int centres[NumCarriers][$];
  int s_slip_frame[NumCarriers];
  int s_slip_checks[NumCarriers];

  // restart in the clock of a data symbol's first sample on sym_o
  localparam int unsigned PeriodClocks = ClocksPerSymbol;
  int restart_at[NumCarriers];
  int restart_target[NumCarriers];
  int restart_clock[NumCarriers];
  int restart_starts[NumCarriers];
  int restart_slips[NumCarriers];
  int restart_sym_valid[NumCarriers];
  int restart_late_starts[NumCarriers];
  int restart_detects[NumCarriers];

  // input sample ring to check the framed data
  logic [31:0] ring[NumCarriers][8192];

  int hex_fd;
  int hits = 0, misses = 0;
  real worst_timing = 0.0, worst_offset = 0.0;
  real earliest = 0.0, latest = 0.0, timing_sum = 0.0;
  int timed = 0, late_d0 = 0;

  function automatic void start_trial();
    for (int c = 0; c < NumCarriers; c++) begin
      in_count[c] = 0;
      cap_count[c] = 0;
      open_symbol[c] = 0;
      r_start[c] = -100000;
      detect_seen[c] = 0;
      result_seen[c] = 0;
      result_pass[c] = 0;
      result_shift[c] = 0;
      symbol_log[c].delete();
      data_starts[c] = 0;
      s_checks[c] = 0;
      slope_err[c] = 0.0;
      mag_err[c] = 0.0;
      frames_seen[c] = 0;
      slips_seen[c] = 0;
      slip_kinds[c] = 0;
      win_jumps[c] = 0;
      loop_jumps[c] = 0;
      last_win[c] = -1;
      ref_meas_due[c] = 0;
      ref_meas_wait[c] = 0;
      settle_jumps[c] = 0;
      fail_pulses[c] = 0;
      restart_reqs[c] = 0;
      reqs_with_fail[c] = 0;
      results_seen[c] = 0;
      lock_losses[c] = 0;
      reqs_with_loss[c] = 0;
      s_frames[c] = 0;
      fails_at_loss[c] = -1;
      loss_with_fail[c] = 0;
      loss_frame[c] = -1;
      corr_rows[c] = 0;
      centres[c].delete();
      s_slip_frame[c] = -1;
      s_slip_checks[c] = 0;
      restart_at[c] = -1;
      restart_target[c] = 1 + c % 3;
      restart_clock[c] = -1;
      restart_starts[c] = -1;
      restart_slips[c] = 0;
      restart_sym_valid[c] = 0;
      restart_late_starts[c] = 0;
      restart_detects[c] = 0;
    end
  endfunction

  // cut plateau: no detection from the run that the hold-off cut, the next S detected in place
  function automatic string cut_cause(int t, int c);
    int r_err = r_start[c] - expect_r_start[t][c];
    real frac = $itor(status_o[c].frac_offset) / 32768.0;
    real offset_err = result_shift[c] + frac - cfo[t][c];
    string cause = "";
    if (detect_seen[c] == 0) cause = "no detection";
    else if (r_start[c] < 0) cause = "no R window";
    else if (r_err > CutTol || r_err < -CutTol)
      cause = $sformatf("R window at %0d, expected %0d", r_start[c], expect_r_start[t][c]);
    else if (result_seen[c] == 0) cause = "no integer offset result";
    else if (!result_pass[c]) cause = "integer offset check failed";
    else if (offset_err > offset_tol[t][c] || offset_err < -offset_tol[t][c])
      cause = $sformatf("offset %0.3f for %0.3f", result_shift[c] + frac, cfo[t][c]);
    $display(
        "MEASURED sync_cut_plateau trial=%0d carrier=%0d cut_center_late=%0d r_start=%0d expected=%0d",
        t, c, cut_late[t][c], r_start[c], expect_r_start[t][c]);
    return cause;
  endfunction

  // restart clock: the head still raises data_start, its sample is dropped, nothing old follows
  function automatic string restart_cause(int c);
    string cause = "";
    if (restart_clock[c] < 0) cause = $sformatf("D%0d never started", restart_target[c] - 1);
    else if (restart_slips[c] != 0) cause = "slip before the restart, head clock not predicted";
    else if (restart_starts[c] != restart_target[c] + 1)
      cause = $sformatf(
          "%0d data starts up to the restart clock, %0d expected",
          restart_starts[c],
          restart_target[c] + 1
      );
    else if (restart_sym_valid[c] != 0) cause = "old sample on sym_o in the restart clock";
    else if (restart_late_starts[c] != 0)
      cause = $sformatf("%0d data starts after the restart", restart_late_starts[c]);
    else if (restart_detects[c] == 0) cause = "no detection after the restart";
    $display(
        "MEASURED sync_restart_clock carrier=%0d head=D%0d clock=%0d data_starts=%0d sym_valid=%0d later_starts=%0d detections_after=%0d",
        c, restart_target[c], restart_clock[c], restart_starts[c], restart_sym_valid[c],
        restart_late_starts[c], restart_detects[c]);
    return cause;
  endfunction

  // The check rule of the synchronization chapter applied to the check outcomes of each case,
  // over frames 1 to 3, whose checks every trial reaches. Gives the frame of the lock loss (-1 for
  // none), whether R's failure caused it, the rsearch_fail pulses up to it and the frames whose S
  // check passes.
  function automatic void predict_checks(int t, int c, output int lost, output int on_r,
                                         output int pulses, output int passed);
    int limit = (fail_limit[t][c] == 0) ? 1 : fail_limit[t][c];
    int count = 0;
    int kind = check_case[t][c];
    int from = check_frame[t][c];
    lost   = -1;
    on_r   = 0;
    pulses = 0;
    passed = 0;
    for (int f = 1; f <= 3 && lost < 0; f++) begin
      bit s_ok = !(kind == 1 && f == from) && !(kind == 2 && f >= from);
      bit r_ok = !(kind == 0 && f >= from) && !(kind == 1 && f == from);
      if (s_ok) passed |= 1 << f;
      else begin
        count++;
        if (count >= limit) lost = f;
      end
      if (lost < 0) begin
        if (r_ok) count = 0;
        else begin
          pulses++;
          count++;
          if (count >= limit) begin
            lost = f;
            on_r = 1;
          end
        end
      end
    end
  endfunction

  function automatic string checks_cause(int t, int c);
    int lost, on_r, pulses, passed;
    string cause = "";
    predict_checks(t, c, lost, on_r, pulses, passed);
    if (fail_pulses[c] != pulses)
      cause = $sformatf("%0d rsearch_fail pulses, %0d expected", fail_pulses[c], pulses);
    else if ((s_frames[c] & 14) != passed)
      cause = $sformatf(
          "S checks passed in frames 0x%0h, 0x%0h expected", s_frames[c] & 14, passed
      );
    else if (lost < 0) begin
      if (lock_losses[c] != 0 || restart_reqs[c] != 0)
        cause = $sformatf(
            "%0d lock losses and %0d restart requests, none expected",
            lock_losses[c],
            restart_reqs[c]
        );
      else if (status_o[c].state != SyncTrack) cause = "not in track";
    end else begin
      if (lock_losses[c] != 1) cause = $sformatf("%0d lock losses, 1 expected", lock_losses[c]);
      else if (restart_reqs[c] != 1 || reqs_with_loss[c] != 1)
        cause = "restart_req not once and together with lock_loss";
      else if (loss_frame[c] != lost)
        cause = $sformatf("lock lost in frame %0d, expected in frame %0d", loss_frame[c], lost);
      else if (loss_with_fail[c] != on_r || fails_at_loss[c] != pulses)
        cause = $sformatf(
            "lock lost at rsearch_fail pulse %0d (with a pulse %0d), expected %0d (%0d)",
            fails_at_loss[c],
            loss_with_fail[c],
            pulses,
            on_r
        );
      else if (status_o[c].state != SyncSearch) cause = "not back in search";
    end
    $display(
        "MEASURED sync_checks trial=%0d carrier=%0d case=%0d fail_limit=%0d rsearch_fail=%0d s_passed=0x%0h lock_loss=%0d loss_frame=%0d loss_at_fail=%0d expected_loss_frame=%0d",
        t, c, check_case[t][c], fail_limit[t][c], fail_pulses[c], s_frames[c], lock_losses[c],
        loss_frame[c], fails_at_loss[c], lost);
    return cause;
  endfunction

  function automatic void finish_trial(int t);
    if (mode == "cut" || mode == "restart") begin
      for (int c = 0; c < NumCarriers; c++) begin
        string cause = (mode == "cut") ? cut_cause(t, c) : restart_cause(c);
        if (cause == "") hits++;
        else begin
          misses++;
          $display("MEASURED sync_miss seed=%0d trial=%0d carrier=%0d cfo=%0.3f cause=%s",
                   seed[t][c], t, c, cfo[t][c], cause);
        end
      end
      return;
    end
    for (int c = 0; c < NumCarriers; c++) begin
      real   useful = s_start[t][c] + SymLen + CpLen;
      real   timing = r_start[c] - (useful - DetectLead);
      real   frac = $itor(status_o[c].frac_offset) / 32768.0;
      real   total = result_shift[c] + frac;
      real   offset_err = total - cfo[t][c];
      string cause = "";
      if (detect_seen[c] == 0) cause = "no detection";
      else if (r_start[c] < 0) cause = "no R window";
      else if (timing > TimingTol || timing < -TimingTol) cause = $sformatf("timing %0.0f", timing);
      else if (result_seen[c] == 0) cause = "no integer offset result";
      else if (!result_pass[c]) cause = "integer offset check failed";
      else if (offset_err > offset_tol[t][c] || offset_err < -offset_tol[t][c])
        cause = $sformatf("offset %0.4f for %0.4f", total, cfo[t][c]);
      if (mode == "directed" && withhold[t][c] == 0) begin
        // no R result in acquire: one failure with a restart request, then search until restart
        if (cause == "no integer offset result") cause = "";
        if (cause == "" && results_seen[c] != 0)
          cause = $sformatf("%0d integer offset results for a withheld R", results_seen[c]);
        if (cause == "" && fail_pulses[c] != 1)
          cause = $sformatf(
              "%0d rsearch_fail pulses for a missing R result in acquire", fail_pulses[c]
          );
        if (cause == "" && restart_reqs[c] != 1)
          cause = $sformatf(
              "%0d restart requests for a missing R result in acquire", restart_reqs[c]
          );
        if (cause == "" && reqs_with_fail[c] != 1)
          cause = "restart_req not together with rsearch_fail";
        if (cause == "" && lock_losses[c] != 0)
          cause = $sformatf("%0d lock losses in acquire", lock_losses[c]);
        if (cause == "" && status_o[c].state != SyncSearch) cause = "not back in search";
        if (cause == "" && s_checks[c] != 0)
          cause = $sformatf("%0d detections after the restart request", s_checks[c]);
        if (cause == "" && symbol_log[c].size() != 1 + n_data[t][c])
          cause = $sformatf("%0d symbols framed, framer did not stop at S", symbol_log[c].size());
        $display(
            "MEASURED sync_directed trial=%0d carrier=%0d withheld R of frame 0: rsearch_fail=%0d restart_req=%0d symbols=%0d state=%0d",
            t, c, fail_pulses[c], restart_reqs[c], symbol_log[c].size(), status_o[c].state);
      end else if (mode == "directed" && withhold[t][c] > 0 && fail_limit[t][c] <= 1) begin
        // missing R result in track at fail_limit 1: lock loss and restart request together
        if (cause == "" && fail_pulses[c] != 1)
          cause = $sformatf("%0d rsearch_fail pulses for a missing R result", fail_pulses[c]);
        if (cause == "" && lock_losses[c] != 1)
          cause = $sformatf("%0d lock losses at fail_limit %0d", lock_losses[c], fail_limit[t][c]);
        if (cause == "" && (restart_reqs[c] != 1 || reqs_with_loss[c] != 1))
          cause = "restart_req not together with lock_loss";
        if (cause == "" && status_o[c].state != SyncSearch) cause = "not back in search";
        if (cause == "" && symbol_log[c].size() != 3 + 2 * n_data[t][c])
          cause = $sformatf("%0d symbols framed, framer did not stop at S", symbol_log[c].size());
        $display(
            "MEASURED sync_directed trial=%0d carrier=%0d withheld R of frame %0d: rsearch_fail=%0d lock_loss=%0d restart_req=%0d symbols=%0d",
            t, c, withhold[t][c], fail_pulses[c], lock_losses[c], restart_reqs[c],
            symbol_log[c].size());
      end else if (mode == "checks") begin
        if (cause == "") cause = checks_cause(t, c);
      end else if (mode == "directed") begin
        int expect_symbols = 2 + 2 * n_data[t][c];
        int expect_fails = withhold[t][c] > 0 ? 1 : 0;
        if (cause == "" && symbol_log[c].size() < expect_symbols)
          cause = $sformatf("%0d symbols framed", symbol_log[c].size());
        if (cause == "" && data_starts[c] < 2 * n_data[t][c])
          cause = $sformatf("%0d data starts", data_starts[c]);
        if (cause == "" && s_checks[c] < 1) cause = "S of frame 1 not confirmed";
        if (cause == "" && status_o[c].state != SyncTrack) cause = "not in track";
        if (hold_meas != 0) begin
          if (cause == "" && slips_seen[c] != 1)
            cause = $sformatf("%0d steps without reference measurements", slips_seen[c]);
        end else begin
          if (cause == "" && slips_seen[c] < 4)
            cause = $sformatf("%0d slips after an 8-sample correction", slips_seen[c]);
          if (cause == "" && slip_kinds[c] != 3) cause = "no slip on both S and R";
          if (cause == "" && s_slip_checks[c] < 1)
            cause = "S check missed after a slip at the start of S";
          if (cause == "" && settle_jumps[c] != 1)
            cause = $sformatf(
                "%0d 8-sample steps after the first reference measurement", settle_jumps[c]
            );
        end
        if (cause == "" && win_jumps[c] != 0)
          cause = $sformatf("%0d window offset jumps", win_jumps[c]);
        if (cause == "" && loop_jumps[c] != 0)
          cause = $sformatf("%0d loop state jumps at slips", loop_jumps[c]);
        if (cause == "" && mag_err[c] > 3.0)
          cause = $sformatf("derotated magnitude error %0.2f", mag_err[c]);
        if (cause == "" && slope_err[c] > 1.0e-4)
          cause = $sformatf("derotation slope error %g", slope_err[c]);
        // a passed check clears the count, and a later missing R is still counted once
        if (cause == "" && fail_pulses[c] != expect_fails)
          cause = $sformatf("%0d rsearch_fail pulses, %0d expected", fail_pulses[c], expect_fails);
        if (cause == "" && lock_losses[c] != 0)
          cause = $sformatf(
              "%0d lock losses with fail_limit %0d", lock_losses[c], fail_limit[t][c]
          );
        if (cause == "" && restart_reqs[c] != 0)
          cause = $sformatf(
              "%0d restart requests with fail_limit %0d", restart_reqs[c], fail_limit[t][c]
          );
        $display(
            "MEASURED sync_directed trial=%0d carrier=%0d cfo=%0.2f timing=%0.0f offset_err=%0.4f slope_err=%0.2e mag_err=%0.2f slips=%0d fail_limit=%0d rsearch_fail=%0d",
            t, c, cfo[t][c], timing, offset_err, slope_err[c], mag_err[c], slips_seen[c],
            fail_limit[t][c], fail_pulses[c]);
        if (centres[c].size() >= 2)
          $display(
              "MEASURED sync_slip_on_s trial=%0d carrier=%0d slip_frame=%0d checks_after_slip=%0d centre_shift=%0d",
              t,
              c,
              s_slip_frame[c],
              s_slip_checks[c],
              centres[c][1] - centres[c][0] - (n_data[t][c] + 2) * int'(SymLen)
          );
        if (centre_fd != 0)
          foreach (centres[c][k]) $fdisplay(centre_fd, "%0d %0d %0d %0d", t, c, k, centres[c][k]);
      end
      if (timing > worst_timing || -timing > worst_timing)
        worst_timing = timing < 0 ? -timing : timing;
      // a window more than 24 samples late leaves D0 without lead until R's correction
      if (detect_seen[c] != 0 && r_start[c] >= 0) begin
        if (timed == 0 || timing < earliest) earliest = timing;
        if (timed == 0 || timing > latest) latest = timing;
        timing_sum += timing;
        timed++;
        if (timing > 24.0) late_d0++;
      end
      if (offset_err > worst_offset || -offset_err > worst_offset)
        worst_offset = offset_err < 0 ? -offset_err : offset_err;
      if (cause == "") hits++;
      else begin
        misses++;
        $display("MEASURED sync_miss seed=%0d trial=%0d carrier=%0d cfo=%0.3f cause=%s",
                 seed[t][c], t, c, cfo[t][c], cause);
      end
    end
  endfunction

  // one framed symbol finished
  function automatic void symbol_done(int c);
    real sum_slope = 0.0, worst_mag = 0.0;
    real expect_step;
    // phase step of y conj(x) per sample against the derotator word
    expect_step = -2.0 * Pi * $itor(status_o[c].frac_offset) * 128.0 / 4294967296.0;
    for (int k = 0; k < FftN; k++) begin
      real mx = $sqrt(in_re[c][k] ** 2 + in_im[c][k] ** 2);
      real my = $sqrt(cap_re[c][k] ** 2 + cap_im[c][k] ** 2);
      if ((mx - my > worst_mag) || (my - mx > worst_mag)) worst_mag = mx > my ? mx - my : my - mx;
    end
    for (int k = 0; k + 1 < FftN; k++) begin
      real ar = cap_re[c][k] * in_re[c][k] + cap_im[c][k] * in_im[c][k];
      real ai = cap_im[c][k] * in_re[c][k] - cap_re[c][k] * in_im[c][k];
      real br = cap_re[c][k+1] * in_re[c][k+1] + cap_im[c][k+1] * in_im[c][k+1];
      real bi = cap_im[c][k+1] * in_re[c][k+1] - cap_re[c][k+1] * in_im[c][k+1];
      sum_slope += $atan2(bi * ar - br * ai, br * ar + bi * ai);
    end
    if (worst_mag > mag_err[c]) mag_err[c] = worst_mag;
    if ((sum_slope / (FftN - 1) - expect_step > slope_err[c]) ||
        (expect_step - sum_slope / (FftN - 1) > slope_err[c]))
      slope_err[c] = sum_slope / (FftN - 1) > expect_step ? sum_slope / (FftN - 1) - expect_step :
          expect_step - sum_slope / (FftN - 1);
  endfunction

  function automatic void queue_bins(int c, tag_t tag);
    real re[FftN], im[FftN];
    stream_t s;
    // the index is formed in int, so a negative q stays negative
    int shift = int'(bin_shift_o[c]);
    int size = int'(FftN);
    for (int k = 0; k < FftN; k++) begin
      re[k] = cap_re[c][k];
      im[k] = cap_im[c][k];
    end
    fft(re, im);
    s.carrier = c;
    s.tag = tag;
    for (int v = -4; v <= 772; v++) begin
      int k = ((v - 384 + shift) % size + size) % size;
      s.values[v+4].re = sat16(re[k] / 32.0);
      s.values[v+4].im = sat16(im[k] / 32.0);
    end
    pending.push_back(s);
  endfunction

  // framed output monitor; a late detection can leave the tail of a symbol streaming into the
  // next trial, and that tail belongs to no symbol of the new trial
  always @(posedge clk_i) begin
    if (rst_ni && sym_o.valid && (sym_o.tag.first || open_symbol[sym_o.tag.carrier])) begin
      automatic int c = sym_o.tag.carrier;
      automatic int arrival = trial_clock - LatencyClocks;
      int j;
      if ((arrival - Idle - c) % 4 != 0) begin
        $display("RESULT sync_slot FAIL carrier %0d at clock %0d", c, trial_clock);
        errors++;
      end
      j = (arrival - Idle - c) / 4 - FftN;
      if (sym_o.tag.first) begin
        automatic int win = int'(sym_o.tag.win_offset);
        // a single slip, the 16-sample step that takes out most of the detection's lead before D0,
        // or the step that takes out the first reference measurement's 8 samples at once
        if (last_win[c] >= 0 && ref_meas_due[c] >= 2 && win == last_win[c] + 8 * 256)
          settle_jumps[c]++;
        else if (last_win[c] >= 0 && win != last_win[c] && win != last_win[c] + 256 &&
            !(sym_o.tag.kind == SymD && sym_o.tag.frame == 0 && sym_o.tag.data_index == 0 &&
              win == last_win[c] + 16 * 256))
          win_jumps[c]++;
        last_win[c] = win;
        cap_count[c] = 0;
        open_symbol[c] = 1;
        if (sym_o.tag.kind == SymR && sym_o.tag.frame == 0) r_start[c] = j;
      end
      if (cap_count[c] < FftN) begin
        automatic logic [31:0] word = ring[c][j&8191];
        cap_re[c][cap_count[c]] = $itor(sym_o.data.re);
        cap_im[c][cap_count[c]] = $itor(sym_o.data.im);
        in_re[c][cap_count[c]]  = $itor($signed(word[31:16]));
        in_im[c][cap_count[c]]  = $itor($signed(word[15:0]));
      end
      cap_count[c]++;
      if (sym_o.tag.last) begin
        open_symbol[c] = 0;
        if (cap_count[c] != FftN || !sym_o.tag.last) begin
          $display("RESULT sync_symbol_length FAIL carrier %0d count %0d", c, cap_count[c]);
          errors++;
        end
        symbol_log[c].push_back({sym_o.tag.frame, 6'(sym_o.tag.data_index), sym_o.tag.kind});
        if (sym_o.tag.kind == SymR && int'(sym_o.tag.frame) != withhold[cur_trial][c])
          queue_bins(c, sym_o.tag);
        symbol_done(c);
      end
    end
  end

  // events and results
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (dut.corr_row.valid && dut.corr_row.epoch == epoch_i[dut.corr_row.carrier]) begin
        automatic int c = int'(dut.corr_row.carrier);
        if (dut.corr_row.detect) centres[c].push_back(corr_rows[c] - int'(dut.corr_row.age));
        corr_rows[c]++;
      end
      for (int c = 0; c < NumCarriers; c++) begin
        if (restart_i[c]) corr_rows[c] = 0;
        if (slip_o[c] && dut.u_framer.kind_q[c] == SymS)
          s_slip_frame[c] = int'(dut.u_framer.frame_q[c]);
        if (frame_detected_o[c]) begin
          if (detect_seen[c] == 0) detect_seen[c] = 1;
          else begin
            s_checks[c]++;
            s_frames[c] |= 1 << dut.u_framer.frame_q[c];
          end
          if (dut.u_framer.kind_q[c] == SymS && s_slip_frame[c] == int'(dut.u_framer.frame_q[c]))
            s_slip_checks[c]++;
        end
        if (data_start_o[c]) data_starts[c]++;
        if (mode == "restart") begin
          // the next head follows D(target - 1) by exactly one period when no slip comes between
          if (data_start_o[c] && restart_at[c] < 0 && data_starts[c] == restart_target[c])
            restart_at[c] = trial_clock + PeriodClocks;
          if (slip_o[c] && restart_at[c] >= 0 && restart_clock[c] < 0) restart_slips[c]++;
          if (restart_i[c] && restart_at[c] >= 0) begin
            restart_clock[c]  = trial_clock;
            restart_starts[c] = data_starts[c];
            if (sym_o.valid && sym_o.tag.carrier == carrier_t'(c)) restart_sym_valid[c]++;
          end else if (restart_clock[c] >= 0) begin
            if (data_start_o[c] && trial_clock <= restart_clock[c] + 3 * PeriodClocks)
              restart_late_starts[c]++;
            if (frame_detected_o[c]) restart_detects[c]++;
          end
        end
        if (rsearch_fail_o[c]) fail_pulses[c]++;
        if (restart_req_o[c]) restart_reqs[c]++;
        if (restart_req_o[c] && rsearch_fail_o[c]) reqs_with_fail[c]++;
        if (slip_o[c]) begin
          slips_seen[c]++;
          if (dut.u_framer.kind_q[c] == SymS) slip_kinds[c] |= 1;
          if (dut.u_framer.kind_q[c] == SymR) slip_kinds[c] |= 2;
          if (status_o[c].freq_loop != 0 || status_o[c].time_loop != 0) loop_jumps[c]++;
        end
        if (lock_loss_o[c]) begin
          lock_losses[c]++;
          fails_at_loss[c] = fail_pulses[c];
          loss_with_fail[c] = rsearch_fail_o[c];
          loss_frame[c] = int'(dut.u_framer.frame_q[c]);
        end
        if (lock_loss_o[c] && restart_req_o[c]) reqs_with_loss[c]++;
      end
      if (mode == "directed" && rsearch_o.valid && rsearch_o.pass && result_seen[rsearch_o.carrier] == 0)
        ref_meas_due[rsearch_o.carrier] = 1;
      if (rsearch_o.valid) results_seen[rsearch_o.carrier]++;
      if (rsearch_o.valid && result_seen[rsearch_o.carrier] == 0) begin
        result_seen[rsearch_o.carrier]  = 1;
        result_pass[rsearch_o.carrier]  = rsearch_o.pass;
        result_shift[rsearch_o.carrier] = rsearch_o.shift;
      end
    end
  end

  // Two reference measurements after acquisition, each reading R's window 40 samples before the
  // useful part, so 8 samples early once the loop's 16-sample step before D0 is taken. The first is
  // stepped out at once. The second, a period later, orders 8 more samples, which come as single
  // slips across the next S and R.
  always @(posedge clk_i) begin
    meas_i <= '0;
    for (int c = 0; c < NumCarriers; c++) begin
      if (ref_meas_due[c] == 2 && ref_meas_wait[c] < 4 * SymLen) ref_meas_wait[c]++;
      else if (ref_meas_due[c] == 2) ref_meas_due[c] = 3;
    end
    for (int c = 0; c < NumCarriers; c++) begin
      if (hold_meas == 0 && (ref_meas_due[c] == 1 || ref_meas_due[c] == 3)) begin
        meas_i.valid <= 1'b1;
        meas_i.carrier <= carrier_t'(c);
        meas_i.epoch <= epoch_i[c];
        meas_i.from_ref <= 1'b1;
        meas_i.delay <= -16'sd10240;
        ref_meas_due[c]++;
        break;
      end
    end
  end

  // bin tap driver
  int gap = 0;
  int bin_pos = -1;
  stream_t active;
  always @(posedge clk_i) begin
    bin_i <= '0;
    if (bin_pos >= 0) begin
      bin_i.valid <= 1'b1;
      bin_i.tag <= active.tag;
      bin_i.tag.first <= bin_pos == 0;
      bin_i.tag.last <= bin_pos == NumBinsOut - 1;
      bin_i.tag.bin_shift <= bin_shift_o[active.carrier];
      bin_i.v <= VExtW'(bin_pos - 4);
      bin_i.data <= active.values[bin_pos];
      bin_pos = (bin_pos == NumBinsOut - 1) ? -1 : bin_pos + 1;
      gap = 0;
    end else begin
      gap++;
      if (gap >= 247 && pending.size() > 0) begin
        active  = pending.pop_front();
        bin_pos = 0;
      end
    end
  end

  // stimulus
  initial begin
    int got;
    logic [31:0] word;
    string dir;
    string centre_path;
    longint watchdog;
    if (!$value$plusargs("stim=%s", dir)) $fatal(1, "no +stim");
    if (!$value$plusargs("mode=%s", mode)) mode = "directed";
    void'($value$plusargs("hold_meas=%d", hold_meas));
    if ($value$plusargs("centres=%s", centre_path)) begin
      centre_fd = $fopen(centre_path, "w");
      if (centre_fd == 0) $fatal(1, "cannot open %s", centre_path);
    end
    load_trials({dir, "/trials.txt"});
    if (mode == "cut") load_expect({dir, "/expect.txt"});
    if (mode == "checks") load_checks({dir, "/checks.txt"});
    hex_fd = $fopen({dir, "/samples.hex"}, "r");
    if (hex_fd == 0) $fatal(1, "cannot open samples");
    sample_i = '0;
    restart_i = '0;
    meas_i = '0;
    for (int c = 0; c < NumCarriers; c++) begin
      epoch_i[c] = epoch_t'(c);
      cfg_i[c] = '0;
      cfg_i[c].enable = 1'b1;
      cfg_i[c].det_threshold = 16'h6000;
      cfg_i[c].fail_limit = 4'd3;
      cfg_i[c].freq_kp_shift = 4'd15;
      cfg_i[c].freq_ki_shift = 4'd4;
      cfg_i[c].time_kp_shift = 4'd2;
      cfg_i[c].time_ki_shift = 4'd6;
      plan_i[c] = '0;
      plan_i[c].ok = 1'b1;
    end
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    watchdog = 0;
    for (int t = 0; t < trial_count; t++) begin
      automatic int total = Idle + 4 * samples[t][0];
      cur_trial = t;
      for (int c = 0; c < NumCarriers; c++) begin
        cfg_i[c].n_data = 8'(n_data[t][c]);
        cfg_i[c].fail_limit = 4'(fail_limit[t][c]);
      end
      start_trial();
      for (int k = 0; k < total; k++) begin
        got = $fscanf(hex_fd, "%h\n", word);
        if (got != 1) $fatal(1, "stimulus ended early");
        @(negedge clk_i);
        trial_clock = k;
        restart_i   = '0;
        if (k == 8) begin
          restart_i = '1;
          for (int c = 0; c < NumCarriers; c++) epoch_i[c] = epoch_i[c] + 1'b1;
        end
        for (int c = 0; c < NumCarriers; c++) begin
          if (mode == "restart" && restart_at[c] == k) begin
            restart_i[c] = 1'b1;
            epoch_i[c]   = epoch_i[c] + 1'b1;
          end
        end
        sample_i.valid   = k >= Idle;
        sample_i.carrier = carrier_t'(clock_count % 4);
        clock_count++;
        sample_i.data = word;
        if (k >= Idle) begin
          automatic int c = int'(sample_i.carrier);
          ring[c][in_count[c]&8191] = word;
          in_count[c]++;
        end
        watchdog++;
        if (watchdog > 40_000_000) $fatal(1, "watchdog");
      end
      finish_trial(t);
    end
    if (mode == "campaign") begin
      $display("MEASURED sync_detection_rate %0.2f %% (%0d of %0d)",
               100.0 * hits / (hits + misses), hits, hits + misses);
      $display("MEASURED sync_worst_timing_error %0.0f samples", worst_timing);
      $display(
          "MEASURED sync_r_window_late mean %0.1f earliest %0.0f latest %0.0f later_than_24 %0d of %0d",
          timing_sum / (timed > 0 ? timed : 1), earliest, latest, late_d0, timed);
      $display("MEASURED sync_worst_offset_error %0.4f spacings", worst_offset);
      if (hits + misses != 400 || 100 * hits < 99 * (hits + misses)) errors++;
      $display("RESULT sync_detect %s", errors == 0 ? "PASS" : "FAIL");
    end else begin
      if (misses != 0 || hits == 0) errors++;
      $display("RESULT sync_%s %s (%0d of %0d carriers)", mode == "directed" ? "unit" : mode,
               errors == 0 ? "PASS" : "FAIL", hits, hits + misses);
    end
    if (centre_fd != 0) $fclose(centre_fd);
    $finish;
  end

  // trial clock counts from the latest restart window
  initial trial_clock = 0;

endmodule
