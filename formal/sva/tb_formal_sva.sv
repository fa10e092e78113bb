module tb_formal_sva;
  import iw_pkg::*;
  import iw_chest_pkg::*;

  localparam int unsigned Clocks = 200_000;
  localparam int unsigned PoolW = 1024;

  typedef logic [PoolW-1:0] pool_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic high = 1'b1;

  always #5 clk_i = !clk_i;

  function automatic pool_t fresh();
    pool_t value;
    for (int w = 0; w < PoolW / 32; w++) begin
      value[w*32+:32] = $urandom;
    end
    return value;
  endfunction

  // true once in 2^bits clocks
  function automatic logic rare(int unsigned bits);
    return ($urandom & ((32'd1 << bits) - 1)) == 0;
  endfunction

  // ddc second halfband
  logic                  [NumCarriers-1:0] hb2_valid;
  iw_ddc_pkg::hb1_cplx_t [NumCarriers-1:0] hb2_data;
  iw_ddc_pkg::hb1_cplx_t                   hb2_victim_data;

  iw_ddc_hb2_miter #(
      .Victim(1)
  ) u_hb2 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (hb2_valid),
      .data_i       (hb2_data),
      .victim_data_i(hb2_victim_data)
  );

  // whole ddc
  logic     [NumCarriers-1:0]          ddc_valid;
  logic     [NumCarriers-1:0][FeW-1:0] ddc_data;
  fe_plan_t [NumCarriers-1:0]          ddc_plan;
  logic     [NumCarriers-1:0]          ddc_restart;
  logic                                ddc_victim_valid;
  logic     [        FeW-1:0]          ddc_victim_data;
  fe_plan_t                            ddc_victim_plan;
  logic                                ddc_victim_restart;

  iw_ddc_miter #(
      .Victim(2)
  ) u_ddc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (ddc_valid),
      .data_i          (ddc_data),
      .plan_i          (ddc_plan),
      .restart_i       (ddc_restart),
      .victim_valid_i  (ddc_victim_valid),
      .victim_data_i   (ddc_victim_data),
      .victim_plan_i   (ddc_victim_plan),
      .victim_restart_i(ddc_victim_restart)
  );

  // sync correlator, reset held high as in its proof
  logic                           corr_valid;
  cplx_t                          corr_data;
  logic   [NumCarriers-1:0]       corr_restart;
  epoch_t [NumCarriers-1:0]       corr_epoch;
  logic   [NumCarriers-1:0][15:0] corr_threshold;
  logic                           corr_victim_valid;
  cplx_t                          corr_victim_data;
  logic                           corr_victim_restart;
  epoch_t                         corr_victim_epoch;
  logic   [           15:0]       corr_victim_threshold;

  iw_sync_corr_miter #(
      .Victim(3)
  ) u_corr (
      .clk_i             (clk_i),
      .rst_ni            (high),
      .valid_i           (corr_valid),
      .data_i            (corr_data),
      .restart_i         (corr_restart),
      .epoch_i           (corr_epoch),
      .threshold_i       (corr_threshold),
      .victim_valid_i    (corr_victim_valid),
      .victim_data_i     (corr_victim_data),
      .victim_restart_i  (corr_victim_restart),
      .victim_epoch_i    (corr_victim_epoch),
      .victim_threshold_i(corr_victim_threshold)
  );

  // chest write side
  bin_t                          write_bin;
  epoch_t      [NumCarriers-1:0] write_epoch;
  cplx_t                         write_victim_data;
  logic        [     FrameW-1:0] write_victim_frame;
  logic        [   DataIdxW-1:0] write_victim_data_index;
  logic signed [    WinOffW-1:0] write_victim_win_offset;
  bin_shift_t                    write_victim_bin_shift;

  iw_chest_write_miter #(
      .Victim(0)
  ) u_write (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .bin_i              (write_bin),
      .epoch_i            (write_epoch),
      .victim_data_i      (write_victim_data),
      .victim_frame_i     (write_victim_frame),
      .victim_data_index_i(write_victim_data_index),
      .victim_win_offset_i(write_victim_win_offset),
      .victim_bin_shift_i (write_victim_bin_shift)
  );

  // chest jobs
  logic        [NumCarriers-1:0]             jobs_restart;
  epoch_t      [NumCarriers-1:0]             jobs_epoch;
  sym_evt_t                                  jobs_start;
  sym_done_t                                 jobs_done;
  rsearch_t                                  jobs_rsearch;
  logic                                      jobs_pop;
  logic                                      jobs_ref_start;
  carrier_t                                  jobs_ref_carrier;
  logic        [     FrameW-1:0]             jobs_ref_frame;
  carrier_t                                  jobs_look_carrier;
  logic        [            1:0][FrameW-1:0] jobs_look_frame;
  logic        [            1:0][       3:0] jobs_look_meta;
  logic        [            1:0][       2:0] jobs_look_group;
  logic        [      SlotW-1:0]             jobs_look_slot;
  logic        [   DataIdxW-1:0]             jobs_victim_data_index;
  logic signed [    WinOffW-1:0]             jobs_victim_win_offset;
  bin_shift_t                                jobs_victim_bin_shift;
  phase_t                                    jobs_victim_phase;
  bin_shift_t                                jobs_victim_shift;

  iw_chest_jobs_miter #(
      .Victim(1)
  ) u_jobs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .restart_i          (jobs_restart),
      .epoch_i            (jobs_epoch),
      .start_i            (jobs_start),
      .done_i             (jobs_done),
      .rsearch_i          (jobs_rsearch),
      .job_pop_i          (jobs_pop),
      .ref_start_i        (jobs_ref_start),
      .ref_carrier_i      (jobs_ref_carrier),
      .ref_frame_i        (jobs_ref_frame),
      .look_carrier_i     (jobs_look_carrier),
      .look_frame_i       (jobs_look_frame),
      .look_meta_i        (jobs_look_meta),
      .look_group_i       (jobs_look_group),
      .look_slot_i        (jobs_look_slot),
      .victim_data_index_i(jobs_victim_data_index),
      .victim_win_offset_i(jobs_victim_win_offset),
      .victim_bin_shift_i (jobs_victim_bin_shift),
      .victim_phase_i     (jobs_victim_phase),
      .victim_shift_i     (jobs_victim_shift)
  );

  // chest measurement
  logic        [NumCarriers-1:0] meas_restart;
  sym_evt_t                      meas_start;
  sym_evt_t                      meas_done;
  cp_evt_t                       meas_cp;
  capture_t                      meas_capture;
  rsearch_t                      meas_rsearch;
  ref_sum_t                      meas_ref_sum;
  cplx_t                         meas_victim_cp_data;
  logic signed [    WinOffW-1:0] meas_victim_win_offset;
  logic signed [    CordicW-1:0] meas_victim_sum_re;
  logic signed [    CordicW-1:0] meas_victim_sum_im;

  iw_chest_meas_miter #(
      .Victim(2)
  ) u_meas (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .restart_i          (meas_restart),
      .start_i            (meas_start),
      .done_i             (meas_done),
      .cp_i               (meas_cp),
      .capture_i          (meas_capture),
      .rsearch_i          (meas_rsearch),
      .ref_sum_i          (meas_ref_sum),
      .victim_cp_data_i   (meas_victim_cp_data),
      .victim_win_offset_i(meas_victim_win_offset),
      .victim_sum_re_i    (meas_victim_sum_re),
      .victim_sum_im_i    (meas_victim_sum_im)
  );

  // chest engine
  carrier_cfg_t [NumCarriers-1:0]             engine_cfg;
  epoch_t       [NumCarriers-1:0]             engine_epoch;
  logic         [NumCarriers-1:0][NoiseW-1:0] engine_noise;
  logic                                       engine_job_valid;
  job_t                                       engine_job;
  meta_t        [            1:0]             engine_meta;
  stamp_t       [            1:0]             engine_stamp;
  logic                                       engine_slot_valid;
  logic                                       engine_read_phase = 1'b0;
  logic         [   SymWordW-1:0]             engine_ram_rdata;
  cplx_t                                      engine_table_rdata;
  logic         [   DataIdxW-1:0]             engine_victim_data_index;
  logic signed  [    WinOffW-1:0]             engine_victim_win_offset;
  bin_shift_t                                 engine_victim_bin_shift;
  logic         [            1:0]             engine_victim_interp_set;
  logic         [   DataIdxW-1:0]             engine_victim_n_data;
  logic         [     NoiseW-1:0]             engine_victim_noise;
  meta_t        [            1:0]             engine_victim_meta;
  stamp_t       [            1:0]             engine_victim_stamp;
  logic         [   SymWordW-1:0]             engine_victim_ram_rdata;
  cplx_t                                      engine_victim_table_rdata;

  iw_chest_engine_miter #(
      .Victim(3)
  ) u_engine (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (engine_cfg),
      .epoch_i             (engine_epoch),
      .noise_var_i         (engine_noise),
      .job_valid_i         (engine_job_valid),
      .job_i               (engine_job),
      .meta_i              (engine_meta),
      .stamp_i             (engine_stamp),
      .slot_valid_i        (engine_slot_valid),
      .ram_read_phase_i    (engine_read_phase),
      .ram_rdata_i         (engine_ram_rdata),
      .table_rdata_i       (engine_table_rdata),
      .victim_data_index_i (engine_victim_data_index),
      .victim_win_offset_i (engine_victim_win_offset),
      .victim_bin_shift_i  (engine_victim_bin_shift),
      .victim_interp_set_i (engine_victim_interp_set),
      .victim_n_data_i     (engine_victim_n_data),
      .victim_noise_var_i  (engine_victim_noise),
      .victim_meta_i       (engine_victim_meta),
      .victim_stamp_i      (engine_victim_stamp),
      .victim_ram_rdata_i  (engine_victim_ram_rdata),
      .victim_table_rdata_i(engine_victim_table_rdata)
  );

  // csr carrier
  logic         [         7:0] csr_offset;
  logic                        csr_write;
  logic         [ApbDataW-1:0] csr_wdata;
  logic         [ApbDataW-1:0] csr_wmask;
  fe_plan_t                    csr_plan;
  sync_status_t                csr_status;
  logic         [  NoiseW-1:0] csr_noise;
  carrier_evt_t                csr_events;

  iw_csr_carrier_prove u_csr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .offset_i     (csr_offset),
      .write_i      (csr_write),
      .wdata_i      (csr_wdata),
      .wmask_i      (csr_wmask),
      .plan_i       (csr_plan),
      .sync_status_i(csr_status),
      .noise_var_i  (csr_noise),
      .events_i     (csr_events)
  );

  // eq output buffer at full size
  logic                      eq_reserve;
  carrier_t                  eq_carrier;
  logic       [  FrameW-1:0] eq_frame;
  logic       [DataIdxW-1:0] eq_data_index;
  logic                      eq_gap;
  logic                      eq_valid;
  axis_data_t                eq_data;
  logic                      eq_ready;

  iw_eq_buffer_prove #(
      .Depth(2048)
  ) u_eq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reserve_i        (eq_reserve),
      .desc_carrier_i   (eq_carrier),
      .desc_frame_i     (eq_frame),
      .desc_data_index_i(eq_data_index),
      .desc_gap_i       (eq_gap),
      .valid_i          (eq_valid),
      .data_i           (eq_data),
      .m_axis_tready_i  (eq_ready)
  );

  // slowly changing settings
  fe_plan_t [NumCarriers-1:0] plan_q;
  fe_plan_t victim_plan_q;
  epoch_t [NumCarriers-1:0] epoch_q;
  logic [NumCarriers-1:0][15:0] threshold_q;
  tag_t bin_tag_q;
  logic signed [VExtW-1:0] bin_v_q = 11'sd1000;

  task automatic drive();
    pool_t pool;
    pool = fresh();

    for (int c = 0; c < NumCarriers; c++) begin
      if (rare(13)) begin
        plan_q[c] = fe_plan_t'(pool[c*64+:$bits(fe_plan_t)]);
        plan_q[c].ok = !rare(2);
      end
      if (rare(12)) epoch_q[c] = epoch_q[c] + 1'b1;
      if (rare(14)) threshold_q[c] = 16'($urandom);
    end
    if (rare(13)) begin
      victim_plan_q = fe_plan_t'(pool[256+:$bits(fe_plan_t)]);
      victim_plan_q.ok = !rare(2);
    end

    pool = fresh();
    for (int c = 0; c < NumCarriers; c++) begin
      hb2_valid[c] = !rare(1);
      hb2_data[c]  = iw_ddc_pkg::hb1_cplx_t'(pool[c*64+:64]);
    end
    hb2_victim_data = iw_ddc_pkg::hb1_cplx_t'(pool[256+:64]);

    pool = fresh();
    for (int c = 0; c < NumCarriers; c++) begin
      ddc_valid[c] = !rare(9);
      ddc_data[c] = pool[c*16+:16];
      ddc_plan[c] = plan_q[c];
      ddc_restart[c] = rare(12);
    end
    ddc_victim_valid = !rare(9);
    ddc_victim_data = pool[64+:16];
    ddc_victim_plan = victim_plan_q;
    ddc_victim_restart = rare(12);

    pool = fresh();
    corr_valid = !rare(6);
    corr_data = cplx_t'(pool[0+:32]);
    corr_restart = {rare(14), rare(14), rare(14), rare(14)};
    corr_epoch = epoch_q;
    corr_threshold = threshold_q;
    corr_victim_valid = !rare(6);
    corr_victim_data = cplx_t'(pool[32+:32]);
    corr_victim_restart = rare(14);
    corr_victim_epoch = epoch_q[3] + epoch_t'(rare(1));
    corr_victim_threshold = pool[64+:16];

    // whole symbols of bins v = -4 .. 772 in order, with gaps, now and then cut short
    pool = fresh();
    write_bin = bin_t'(pool[0+:$bits(bin_t)]);
    write_bin.valid = 1'b0;
    if (rare(11) || (bin_v_q > $signed(VExtW'(NumActive + GuardBins)))) begin
      bin_tag_q = tag_t'(pool[400+:$bits(tag_t)]);
      bin_v_q   = -VExtW'(signed'(GuardBins));
    end
    if (!rare(2)) begin
      write_bin.valid = 1'b1;
      write_bin.tag = bin_tag_q;
      write_bin.tag.epoch = epoch_q[bin_tag_q.carrier];
      write_bin.tag.first = bin_v_q == -VExtW'(signed'(GuardBins));
      write_bin.tag.last = bin_v_q == VExtW'(NumActive + GuardBins);
      write_bin.v = bin_v_q;
      bin_v_q = bin_v_q + 1'b1;
    end
    write_epoch = epoch_q;
    write_victim_data = cplx_t'(pool[256+:32]);
    write_victim_frame = pool[288+:FrameW];
    write_victim_data_index = pool[300+:DataIdxW];
    write_victim_win_offset = pool[320+:WinOffW];
    write_victim_bin_shift = pool[340+:BinShiftW];

    pool = fresh();
    jobs_restart = {rare(11), rare(11), rare(11), rare(11)};
    jobs_epoch = epoch_q;
    jobs_start = sym_evt_t'(pool[0+:$bits(sym_evt_t)]);
    jobs_start.valid = rare(3);
    jobs_done = sym_done_t'(pool[100+:$bits(sym_done_t)]);
    jobs_done.valid = rare(2);
    jobs_done.info.epoch = epoch_q[jobs_done.info.carrier];
    jobs_rsearch = rsearch_t'(pool[200+:$bits(rsearch_t)]);
    jobs_rsearch.valid = rare(4);
    jobs_rsearch.epoch = epoch_q[jobs_rsearch.carrier];
    jobs_pop = pool[250];
    jobs_ref_start = rare(5);
    jobs_ref_carrier = pool[260+:CarrierW];
    jobs_ref_frame = pool[270+:FrameW];
    jobs_look_carrier = pool[280+:CarrierW];
    jobs_look_frame = pool[290+:2*FrameW];
    jobs_look_meta = pool[310+:8];
    jobs_look_group = pool[320+:6];
    jobs_look_slot = pool[330+:SlotW];
    jobs_victim_data_index = pool[340+:DataIdxW];
    jobs_victim_win_offset = pool[350+:WinOffW];
    jobs_victim_bin_shift = pool[370+:BinShiftW];
    jobs_victim_phase = pool[380+:PhaseW];
    jobs_victim_shift = pool[400+:BinShiftW];

    pool = fresh();
    meas_restart = {rare(12), rare(12), rare(12), rare(12)};
    meas_start = sym_evt_t'(pool[0+:$bits(sym_evt_t)]);
    // rare starts, so that many symbols last the 777 clocks the harness asks before a done event
    meas_start.valid = rare(9);
    meas_done = sym_evt_t'(pool[100+:$bits(sym_evt_t)]);
    meas_done.valid = rare(6);
    meas_cp = cp_evt_t'(pool[200+:$bits(cp_evt_t)]);
    meas_cp.valid = pool[240];
    meas_capture = capture_t'(pool[250+:$bits(capture_t)]);
    meas_capture.valid = rare(5);
    meas_rsearch = rsearch_t'(pool[300+:$bits(rsearch_t)]);
    meas_rsearch.valid = rare(8);
    // the measurement harness makes its own epochs
    meas_rsearch.epoch = u_meas.epoch[meas_rsearch.carrier];
    meas_ref_sum = ref_sum_t'(pool[350+:$bits(ref_sum_t)]);
    meas_ref_sum.valid = rare(8);
    meas_ref_sum.epoch = u_meas.epoch[meas_ref_sum.carrier];
    meas_victim_cp_data = cplx_t'(pool[500+:32]);
    meas_victim_win_offset = pool[540+:WinOffW];
    meas_victim_sum_re = pool[560+:CordicW];
    meas_victim_sum_im = pool[600+:CordicW];

    // jobs of all carriers and both kinds, most of them with a valid slot
    pool = fresh();
    engine_read_phase = !engine_read_phase;
    engine_epoch = epoch_q;
    for (int c = 0; c < NumCarriers; c++) begin
      engine_cfg[c] = '0;
      engine_cfg[c].interp_set = pool[c*2+:2];
      engine_cfg[c].n_data = DataIdxW'(4 + pool[8+c*4+:4]);
      engine_noise[c] = pool[32+c*NoiseW+:NoiseW];
    end
    engine_job_valid = rare(3);
    engine_job = job_t'(pool[200+:$bits(job_t)]);
    engine_job.ref_job = rare(2);
    engine_job.epoch = epoch_q[engine_job.carrier];
    engine_meta = pool[260+:$bits(engine_meta)];
    engine_stamp = pool[330+:$bits(engine_stamp)];
    engine_slot_valid = !rare(3);
    engine_ram_rdata = pool[360+:SymWordW];
    engine_table_rdata = cplx_t'(pool[430+:$bits(cplx_t)]);
    engine_victim_data_index = pool[470+:DataIdxW];
    engine_victim_win_offset = pool[480+:WinOffW];
    engine_victim_bin_shift = pool[500+:BinShiftW];
    engine_victim_interp_set = pool[506+:2];
    engine_victim_n_data = DataIdxW'(4 + pool[508+:4]);
    engine_victim_noise = pool[520+:NoiseW];
    engine_victim_meta = pool[560+:$bits(engine_victim_meta)];
    engine_victim_stamp = pool[630+:$bits(engine_victim_stamp)];
    engine_victim_ram_rdata = pool[670+:SymWordW];
    engine_victim_table_rdata = cplx_t'(pool[740+:$bits(cplx_t)]);

    pool = fresh();
    csr_offset = {2'b00, pool[0+:4], 2'b00};
    csr_write = rare(4);
    csr_wdata = pool[32+:32];
    csr_wmask = pool[64+:32];
    csr_plan = plan_q[0];
    csr_status = sync_status_t'(pool[96+:$bits(sync_status_t)]);
    csr_noise = pool[200+:NoiseW];
    csr_events = carrier_evt_t'(pool[240+:$bits(carrier_evt_t)] & pool[260+:$bits(carrier_evt_t)] &
                                pool[280+:$bits(carrier_evt_t)]);
    csr_events.restart_req = rare(14);

    pool = fresh();
    eq_reserve = rare(7);
    eq_carrier = pool[0+:CarrierW];
    eq_frame = pool[8+:FrameW];
    eq_data_index = pool[16+:DataIdxW];
    eq_gap = rare(3);
    eq_valid = !rare(2);
    eq_data = axis_data_t'(pool[32+:$bits(axis_data_t)]);
    eq_ready = !rare(2);
  endtask

  // activity, so that a quiet harness shows up in the log
  int unsigned ddc_other = 0;
  int unsigned corr_other = 0;
  int unsigned write_other = 0;
  int unsigned jobs_other = 0;
  int unsigned meas_other = 0;
  int unsigned engine_other = 0;
  int unsigned csr_restarts = 0;
  int unsigned eq_beats = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ddc_other <= ddc_other + 32'(u_ddc.sample_a.valid && (u_ddc.sample_a.carrier != 2'd2));
      corr_other <= corr_other + 32'(u_corr.other && u_corr.row_a.valid);
      write_other <= write_other + 32'(u_write.word_other);
      jobs_other <= jobs_other + 32'(u_jobs.job_other);
      meas_other <= meas_other + 32'(u_meas.meas_other);
      engine_other <= engine_other + 32'(u_engine.re_other);
      csr_restarts <= csr_restarts + 32'(u_csr.restart);
      eq_beats <= eq_beats + 32'(u_eq.beat);
    end
  end

  initial begin
    for (int c = 0; c < NumCarriers; c++) begin
      plan_q[c] = '0;
      plan_q[c].ok = 1'b1;
      plan_q[c].nco_word = $urandom;
      epoch_q[c] = '0;
      threshold_q[c] = 16'($urandom);
    end
    victim_plan_q = plan_q[0];
    victim_plan_q.nco_word = $urandom;
    drive();
    @(posedge clk_i);
    #1 rst_ni = 1'b1;
    repeat (Clocks) begin
      @(negedge clk_i);
      drive();
    end
    $display("MEASURED formal-sva ddc_other=%0d corr_other=%0d write_other=%0d jobs_other=%0d",
             ddc_other, corr_other, write_other, jobs_other);
    $display("MEASURED formal-sva meas_other=%0d engine_other=%0d csr_restarts=%0d eq_beats=%0d",
             meas_other, engine_other, csr_restarts, eq_beats);
    $display("RESULT test-formal-sva PASS");
    $finish;
  end

endmodule
