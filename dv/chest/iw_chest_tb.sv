module iw_chest_tb;
  import iw_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  bin_t bin;
  rsearch_t rsearch;
  carrier_cfg_t [NumCarriers-1:0] cfg;
  logic [NumCarriers-1:0] restart;
  epoch_t [NumCarriers-1:0] epoch;
  track_meas_t meas;
  re_t re;
  logic [NumCarriers-1:0][NoiseW-1:0] noise_var;
  logic [QueueLevelW-1:0] queue_max;

  iw_chest dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bin_i          (bin),
      .rsearch_i      (rsearch),
      .cfg_i          (cfg),
      .restart_i      (restart),
      .epoch_i        (epoch),
      .meas_o         (meas),
      .re_o           (re),
      .noise_var_o    (noise_var),
      .job_queue_max_o(queue_max)
  );

  always #5 clk = !clk;

  longint cycle = 0;
  longint end_cycle = 64'h7fff_ffff;
  int stim;
  int log_file;
  string stim_name;
  string log_name;

  // one pending event read ahead from the stimulus file
  string kind;
  longint at;
  int field[13];
  logic have_event;

  task automatic read_event();
    int n;
    n = $fscanf(stim, "%s %d", kind, at);
    if (n != 2) begin
      $display("FATAL stimulus file ended without an E line");
      $finish;
    end
    for (int i = 0; i < 13; i++) begin
      field[i] = 0;
    end
    case (kind)
      "B":
      n = $fscanf(
          stim,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6],
          field[7],
          field[8],
          field[9],
          field[10],
          field[11],
          field[12]
      );
      "S": n = $fscanf(stim, "%d %d %d %d %d\n", field[0], field[1], field[2], field[3], field[4]);
      "G": n = $fscanf(stim, "%d %d %d %d\n", field[0], field[1], field[2], field[3]);
      "X": n = $fscanf(stim, "%d %d\n", field[0], field[1]);
      "Y": n = $fscanf(stim, "%d %d %d %d\n", field[0], field[1], field[2], field[3]);
      "N": n = $fscanf(stim, "%d\n", field[0]);
      "E": begin
        end_cycle = at;
        n = 0;
      end
      default: begin
        $display("FATAL unparsed stimulus line of kind %s", kind);
        $finish;
      end
    endcase
    have_event = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("stim=%s", stim_name) || !$value$plusargs("log=%s", log_name)) begin
      $display("FATAL +stim= and +log= are required");
      $finish;
    end
    stim = $fopen(stim_name, "r");
    log_file = $fopen(log_name, "w");
    if (stim == 0 || log_file == 0) begin
      $display("FATAL cannot open %s or %s", stim_name, log_name);
      $finish;
    end
    bin = '0;
    rsearch = '0;
    cfg = '0;
    restart = '0;
    epoch = '0;
    have_event = 1'b0;
    read_event();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
  end

  // a restart armed by a Y line follows, by a number of clocks, the next reference sum of its
  // carrier into the measurement step (trigger 0) or the clock in which the engine takes the
  // carrier's next reference job from the queue (trigger 1)
  logic relative_armed = 1'b0;
  logic relative_seen = 1'b0;
  int relative_carrier;
  int relative_epoch;
  int relative_wait;
  int relative_trigger;
  logic relative_event;

  assign relative_event = (relative_trigger == 0) ?
      (dut.ref_sum.valid && (int'(dut.ref_sum.carrier) == relative_carrier)) :
      (dut.job_pop && dut.job.ref_job && (int'(dut.job.carrier) == relative_carrier));

  task automatic log_restart(input int carrier, input int new_epoch);
    $fdisplay(log_file, "RESTART %0d %0d %0d %0d", cycle, carrier, new_epoch, 0);
  endtask

  // drive on the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      bin = '0;
      rsearch = '0;
      restart = '0;
      if (relative_armed && !relative_seen && relative_event) begin
        relative_seen = 1'b1;
      end
      if (relative_seen) begin
        if (relative_wait == 0) begin
          restart[relative_carrier] = 1'b1;
          epoch[relative_carrier] = epoch_t'(relative_epoch);
          log_restart(relative_carrier, relative_epoch);
          relative_armed = 1'b0;
          relative_seen = 1'b0;
        end else begin
          relative_wait--;
        end
      end
      while (have_event && kind != "E" && at <= cycle) begin
        case (kind)
          "B": begin
            bin.valid = 1'b1;
            bin.tag.carrier = carrier_t'(field[0]);
            bin.tag.epoch = epoch_t'(field[1]);
            bin.tag.kind = sym_kind_e'(field[2]);
            bin.tag.frame = FrameW'(field[3]);
            bin.tag.data_index = DataIdxW'(field[4]);
            bin.tag.win_offset = WinOffW'(field[5]);
            bin.tag.bin_shift = BinShiftW'(field[6]);
            bin.tag.uncorrected = field[12][0];
            bin.tag.first = field[7][0];
            bin.tag.last = field[8][0];
            bin.v = VExtW'(field[9]);
            bin.data.re = SampleW'(field[10]);
            bin.data.im = SampleW'(field[11]);
          end
          "S": begin
            rsearch.valid = 1'b1;
            rsearch.carrier = carrier_t'(field[0]);
            rsearch.epoch = epoch_t'(field[1]);
            rsearch.frame = FrameW'(field[2]);
            rsearch.pass = field[3][0];
            rsearch.shift = BinShiftW'(field[4]);
          end
          "G": begin
            cfg[field[0]].enable = field[1][0];
            cfg[field[0]].n_data = DataIdxW'(field[2]);
            cfg[field[0]].interp_set = 2'(field[3]);
          end
          "X": begin
            restart[field[0]] = 1'b1;
            epoch[field[0]]   = epoch_t'(field[1]);
            log_restart(field[0], field[1]);
          end
          "N": begin
            $fdisplay(log_file, "NOISE %0d %0d %0d", cycle, field[0], noise_var[field[0]]);
          end
          "Y": begin
            relative_armed = 1'b1;
            relative_seen = 1'b0;
            relative_carrier = field[0];
            relative_epoch = field[1];
            relative_wait = field[2];
            relative_trigger = field[3];
          end
          default: ;
        endcase
        read_event();
      end
      if (cycle >= end_cycle) begin
        $fdisplay(log_file, "END %0d %0d %0d %0d %0d", queue_max, noise_var[0], noise_var[1],
                  noise_var[2], noise_var[3]);
        $fclose(log_file);
        $display("testbench finished at cycle %0d", cycle);
        $finish;
      end
    end
  end

  // record outputs
  int y_re, y_im, h_re, h_im, phase_inc, delay;
  assign y_re = int'(re.y.re);
  assign y_im = int'(re.y.im);
  assign h_re = int'(re.h.re);
  assign h_im = int'(re.h.im);
  assign phase_inc = int'(meas.phase_inc);
  assign delay = int'(meas.delay);

  always @(posedge clk) begin
    if (rst_n && re.valid) begin
      $fdisplay(log_file, "RE %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                re.tag.carrier, re.tag.epoch, re.tag.frame, re.tag.data_index, re.v, re.pilot,
                re.tag.first, re.tag.last, y_re, y_im, h_re, h_im, re.noise_var, re.stale);
    end
    if (rst_n && dut.measured.valid) begin
      $fdisplay(log_file, "DONE %0d %0d %0d %0d %0d %0d", cycle, dut.measured.info.carrier,
                dut.measured.info.kind, dut.measured.info.frame, dut.measured.info.data_index,
                int'(dut.measured.info.win_offset));
    end
    if (rst_n && meas.valid) begin
      $fdisplay(log_file, "MEAS %0d %0d %0d %0d %0d %0d", cycle, meas.carrier, meas.epoch,
                meas.from_ref, phase_inc, delay);
    end
  end

  // watchdog
  initial begin
    #(64'd10 * 64'd3_000_000);
    $display("FATAL watchdog expired");
    $finish;
  end

endmodule
