module iw_chest_engine
  import iw_pkg::*;
  import iw_chest_pkg::*;
  import iw_chest_tables_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  carrier_cfg_t [NumCarriers-1:0]             cfg_i,
    input  epoch_t       [NumCarriers-1:0]             epoch_i,
    input  logic         [NumCarriers-1:0][NoiseW-1:0] noise_var_i,
    // queue head
    input  logic                                       job_valid_i,
    input  job_t                                       job_i,
    output logic                                       job_pop_o,
    // job setup lookups
    output carrier_t     [ LookCopies-1:0]             look_carrier_o,
    output logic         [            1:0][FrameW-1:0] look_frame_o,
    output logic         [            1:0][       3:0] look_meta_o,
    output logic         [            1:0][       2:0] look_group_o,
    input  meta_t        [            1:0]             meta_i,
    input  stamp_t       [            1:0]             stamp_i,
    output logic         [      SlotW-1:0]             look_slot_o,
    input  logic                                       slot_valid_i,
    output logic                                       ref_start_o,
    output carrier_t                                   ref_carrier_o,
    output logic         [     FrameW-1:0]             ref_frame_o,
    // symbol memory read port
    input  logic                                       ram_read_phase_i,
    output logic                                       ram_re_o,
    output logic         [   SymAddrW-1:0]             ram_addr_o,
    input  logic         [   SymWordW-1:0]             ram_rdata_i,
    // pilot table
    output logic                                       table_re_o,
    output logic         [ TableAddrW-1:0]             table_raddr_o,
    input  cplx_t                                      table_rdata_i,
    output logic                                       table_we_o,
    output logic         [ TableAddrW-1:0]             table_waddr_o,
    output cplx_t                                      table_wdata_o,
    // results
    output ref_sum_t                                   ref_sum_o,
    output re_t                                        re_o
);

  `include "iw_assert.svh"

  // pipeline timing: grid slot j issues at 3 j and 3 j + 1 and enters the
  // window at 3 j + GridLat; bin v is filtered at v + FirAt and its re is
  // loaded at v + LoadAt
  localparam int FirTapHigh = int'(FirTaps) + FirTapLow - 1;
  localparam int unsigned CordicLat = CordicIter + 1;
  localparam int unsigned GridLat = CordicLat + 4;
  localparam int unsigned FirAt = GridLat + 3 * FirTapHigh - 1;
  localparam int unsigned FirLat = 7;
  localparam int unsigned LoadAt = FirAt + FirLat - 1;
  localparam int unsigned TurnAt = FirAt + 4;
  localparam int unsigned ReadAt = LoadAt - 1;
  localparam logic ReadParity = 1'(ReadAt % 2);
  localparam int unsigned GridSlots = NumGridPilots + FirTapHigh;
  localparam int unsigned DataEnd = LoadAt + NumActive + 1;
  localparam int unsigned RefBins = NumBinsOut;
  localparam int unsigned RefEnd = RefBins + 1 + CordicLat + 4;
  localparam int unsigned PilotW = SampleW + 3;
  localparam int unsigned RotW = PilotW + 4;
  localparam int unsigned GridValW = SampleW + 2;
  localparam int unsigned TimeW = 10;
  localparam logic signed [15:0] InvGain = 16'sd19898;

  typedef enum logic [2:0] {
    StIdle,
    StCheck,
    StLoad,
    StSetup,
    StAlign,
    StRun,
    StRefRun
  } state_e;

  state_e state_q, state_d;
  job_t job_q;
  logic [1:0] set_q;
  logic [DataIdxW-1:0] ndata_q;
  logic [NoiseW-1:0] noise_q;
  phase_t phase_n_q;
  logic [SegW-1:0] seg_n_q;
  logic job_stale_q;
  logic [2:0] setup_r_q;
  logic [TimeW-1:0] time_q;

  // per pilot phase: weights in quarters, block parity, rotation
  logic [2:0] weight_early_q[4], weight_late_q[4];
  logic block_early_q[4], block_late_q[4];
  phase_t dphase_early_q[4], dphase_late_q[4];
  logic signed [WinOffW-1:0] dwin_early_q[4], dwin_late_q[4];

  // setup of pilot phase r, three stages: indices, lookups, differences
  localparam logic [2:0] SetupEnd = 3'd5;

  logic setup_index, setup_look, setup_diff;

  assign setup_index = (state_q == StSetup) && !setup_r_q[2];
  assign setup_look  = (state_q == StSetup) && (setup_r_q != 3'd0) && (setup_r_q != SetupEnd);
  assign setup_diff  = (state_q == StSetup) && (setup_r_q >= 3'd2);

  // stage 1: pilot symbols and stamp blocks
  logic [1:0] delta;
  logic signed [DataIdxW+1:0] early_m, late_m;
  logic early_ref;
  logic [BlockW-1:0] early_block, late_block;

  assign delta = job_q.data_index[1:0] - setup_r_q[1:0];
  assign early_m = (DataIdxW + 2)'(job_q.data_index) - (DataIdxW + 2)'(delta);
  assign late_m = early_m + (DataIdxW + 2)'(4);
  assign early_ref = early_m < 0;
  assign early_block = early_ref ? '0 : BlockW'(early_m >>> 2) + 1'b1;
  assign late_block = BlockW'(late_m >>> 2) + 1'b1;

  logic [1:0] index_r_q, index_delta_q;
  logic [1:0][3:0] index_meta_q;
  logic [1:0][2:0] index_group_q;
  logic [BlockW-1:0] index_early_block_q, index_late_block_q;
  logic index_late_in_q;
  logic index_early_ref_q;

  always_ff @(posedge clk_i) begin
    if (setup_index) begin
      index_r_q <= setup_r_q[1:0];
      index_delta_q <= delta;
      index_meta_q[0] <= early_ref ? 4'(MetaRef) : {1'b0, early_m[2:0]};
      index_meta_q[1] <= {1'b0, late_m[2:0]};
      index_group_q[0] <= {early_ref ? 1'b1 : early_m[2], setup_r_q[1:0]};
      index_group_q[1] <= {late_m[2], setup_r_q[1:0]};
      index_early_block_q <= early_block;
      index_late_block_q <= late_block;
      index_late_in_q <= (delta != 2'd0) && (late_m < (DataIdxW + 2)'(ndata_q));
      index_early_ref_q <= early_ref;
    end
  end

  // stage 2: phase, offset and stamp lookups
  logic early_ok, late_ok;

  assign early_ok = stamp_i[0].valid && (stamp_i[0].frame == job_q.frame) &&
                    (stamp_i[0].block == index_early_block_q);
  assign late_ok = index_late_in_q && stamp_i[1].valid && (stamp_i[1].frame == job_q.frame) &&
                   (stamp_i[1].block == index_late_block_q);

  logic [1:0] look_r_q, look_delta_q;
  logic look_block_early_q, look_block_late_q;
  meta_t look_meta_q[2];
  logic look_early_ok_q, look_late_ok_q;
  logic look_early_ref_q, look_late_in_q;

  always_ff @(posedge clk_i) begin
    if (setup_look) begin
      look_r_q <= index_r_q;
      look_delta_q <= index_delta_q;
      look_block_early_q <= index_group_q[0][2];
      look_block_late_q <= index_group_q[1][2];
      look_meta_q[0] <= meta_i[0];
      look_meta_q[1] <= meta_i[1];
      look_early_ok_q <= early_ok;
      look_late_ok_q <= late_ok;
      look_early_ref_q <= index_early_ref_q;
      look_late_in_q <= index_late_in_q;
    end
  end

  // the lookup carrier is held in several copies, because each lookup tree puts it on
  // hundreds of select inputs. the copies differ in reset, enable or source, so synthesis
  // keeps them apart
  carrier_t carrier_pop_q, carrier_idle_q, carrier_idle_reset_q;
  carrier_t carrier_check_q, carrier_check_reset_q, carrier_load_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && job_valid_i) begin
      carrier_pop_q <= job_i.carrier;
    end
    if (state_q == StIdle) begin
      carrier_idle_q <= job_i.carrier;
    end
    if (state_q == StCheck) begin
      carrier_check_q <= job_q.carrier;
    end
    if (state_q == StLoad) begin
      carrier_load_q <= job_q.carrier;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_idle_reset_q  <= '0;
      carrier_check_reset_q <= '0;
    end else begin
      if (state_q == StIdle) begin
        carrier_idle_reset_q <= job_i.carrier;
      end
      if (state_q == StCheck) begin
        carrier_check_reset_q <= job_q.carrier;
      end
    end
  end

  always_comb begin
    look_carrier_o[LookMetaPhase0] = carrier_pop_q;
    look_carrier_o[LookMetaWin0] = carrier_idle_reset_q;
    look_carrier_o[LookMetaPhase1] = carrier_idle_q;
    look_carrier_o[LookMetaWin1] = carrier_load_q;
    look_carrier_o[LookStamp0] = carrier_check_q;
    look_carrier_o[LookStamp1] = carrier_check_reset_q;
    look_carrier_o[LookSlot] = job_q.carrier;
    look_slot_o = job_q.slot;
    look_frame_o[0] = job_q.frame;
    look_frame_o[1] = job_q.frame;
    look_meta_o = index_meta_q;
    look_group_o = index_group_q;
    if (state_q == StCheck) begin
      look_meta_o[0] = {1'b0, job_q.data_index[2:0]};
    end
  end

  // job start; the epoch is checked again after the pop, so that a restart in the
  // clock after it drops the job before it sets stamps
  logic job_live, job_current;
  assign job_live = job_valid_i && (job_i.epoch == epoch_i[job_i.carrier]);
  assign job_current = job_q.epoch == epoch_i[job_q.carrier];

  always_comb begin
    state_d   = state_q;
    job_pop_o = 1'b0;
    case (state_q)
      StIdle: begin
        if (job_valid_i) begin
          job_pop_o = 1'b1;
          state_d   = job_live ? StCheck : StIdle;
        end
      end
      StCheck: state_d = (slot_valid_i && job_current) ? StLoad : StIdle;
      StLoad:  state_d = job_q.ref_job ? StAlign : StSetup;
      StSetup: begin
        if (setup_r_q == SetupEnd) begin
          state_d = StAlign;
        end
      end
      StAlign: begin
        if (ram_read_phase_i == (job_q.ref_job ? 1'b0 : ReadParity)) begin
          state_d = job_q.ref_job ? StRefRun : StRun;
        end
      end
      StRun: begin
        if (time_q == TimeW'(DataEnd)) begin
          state_d = StIdle;
        end
      end
      StRefRun: begin
        if (time_q == TimeW'(RefEnd)) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      job_q <= '0;
      set_q <= '0;
      ndata_q <= '0;
      noise_q <= '0;
      phase_n_q <= '0;
      seg_n_q <= '0;
      setup_r_q <= '0;
      time_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == StIdle && job_valid_i) begin
        job_q   <= job_i;
        set_q   <= cfg_i[job_i.carrier].interp_set;
        ndata_q <= cfg_i[job_i.carrier].n_data;
        noise_q <= noise_var_i[job_i.carrier];
      end
      if (state_q == StCheck) begin
        phase_n_q <= meta_i[0].phase;
        seg_n_q   <= meta_i[0].seg;
      end
      setup_r_q <= (state_q == StSetup) ? setup_r_q + 1'b1 : '0;
      time_q <= (state_q == StRun || state_q == StRefRun) ? time_q + 1'b1 : '0;
    end
  end

  assign ref_start_o   = (state_q == StLoad) && job_q.ref_job;
  assign ref_carrier_o = job_q.carrier;
  assign ref_frame_o   = job_q.frame;

  // stage 3: weights, rotations and offset differences, from the window placed from r when
  // the job carries a correction
  logic signed [WinOffW-1:0] win_virtual;
  assign win_virtual = job_q.win_offset + {job_q.correction, WinOffFracW'(0)};

  always_ff @(posedge clk_i) begin
    if (setup_diff) begin
      block_early_q[look_r_q] <= look_block_early_q;
      block_late_q[look_r_q] <= look_block_late_q;
      dphase_early_q[look_r_q] <= phase_n_q - look_meta_q[0].phase;
      dphase_late_q[look_r_q] <= phase_n_q - look_meta_q[1].phase;
      dwin_early_q[look_r_q] <= win_virtual - look_meta_q[0].win_offset;
      dwin_late_q[look_r_q] <= win_virtual - look_meta_q[1].win_offset;
      if (look_early_ok_q && look_late_ok_q) begin
        weight_early_q[look_r_q] <= 3'd4 - 3'(look_delta_q);
        weight_late_q[look_r_q]  <= 3'(look_delta_q);
      end else if (look_early_ok_q) begin
        weight_early_q[look_r_q] <= 3'd4;
        weight_late_q[look_r_q]  <= 3'd0;
      end else if (look_late_ok_q) begin
        weight_early_q[look_r_q] <= 3'd0;
        weight_late_q[look_r_q]  <= 3'd4;
      end else begin
        weight_early_q[look_r_q] <= 3'd0;
        weight_late_q[look_r_q]  <= 3'd0;
      end
    end
  end

  // a pilot that is missing or lies across a missing symbol makes the job stale
  logic early_stale, late_stale;

  assign early_stale = look_early_ref_q ? (seg_n_q != '0) :
      (!look_early_ok_q || (look_meta_q[0].seg != seg_n_q));
  assign late_stale = look_late_in_q && (!look_late_ok_q || (look_meta_q[1].seg != seg_n_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_stale_q <= 1'b0;
    end else if (state_q == StCheck) begin
      job_stale_q <= 1'b0;
    end else if (setup_diff && (early_stale || late_stale)) begin
      job_stale_q <= 1'b1;
    end
  end

  // grid issue, early pilot at 3 j and late pilot at 3 j + 1
  logic run, ref_run;
  logic [8:0] slot_q;
  logic [1:0] sub_q;
  logic signed [9:0] grid_k_q;

  assign run = state_q == StRun;
  assign ref_run = state_q == StRefRun;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      sub_q <= '0;
      grid_k_q <= '0;
    end else if (!run) begin
      slot_q <= '0;
      sub_q <= '0;
      grid_k_q <= -10'sd383;
    end else begin
      if (sub_q == 2'd2) begin
        sub_q <= '0;
        slot_q <= slot_q + 1'b1;
        grid_k_q <= grid_k_q + 10'sd3;
      end else begin
        sub_q <= sub_q + 1'b1;
      end
    end
  end

  logic issue, issue_late, issue_pilot;
  logic [1:0] issue_r;
  logic [2:0] issue_weight;

  assign issue = run && (sub_q != 2'd2) && (slot_q < 9'(GridSlots));
  assign issue_late = sub_q[0];
  assign issue_r = slot_q[1:0];
  assign issue_weight = issue_late ? weight_late_q[issue_r] : weight_early_q[issue_r];
  assign issue_pilot = issue && (slot_q < 9'(NumGridPilots)) && (issue_weight != 3'd0);

  // stage s0: table read, delay ramp product and the turn by the set's centre
  logic s0_valid, s0_late, s0_pilot;
  logic [2:0] s0_weight;
  phase_t s0_dphase;
  logic signed [25:0] s0_ramp;
  logic [7:0] centre_product;
  logic [7:0] s0_centre;

  assign centre_product = 8'(grid_k_q) * 8'(FirCentre[set_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    s0_late   <= issue_late;
    s0_pilot  <= issue_pilot;
    s0_weight <= issue_weight;
    s0_dphase <= issue_late ? dphase_late_q[issue_r] : dphase_early_q[issue_r];
    s0_ramp   <= 26'(grid_k_q) * 26'(issue_late ? dwin_late_q[issue_r] : dwin_early_q[issue_r]);
    s0_centre <= centre_product;
  end

  // stage s1: pilot and angle
  // the pilot is registered straight from the table, because the macro's output delay
  // leaves no room for the weighting and the pre-rotation in the same clock
  logic s1_valid, s1_late;
  logic [2:0] s1_weight;
  logic signed [PilotW-1:0] s1_pilot_re, s1_pilot_im;
  phase_t s1_angle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_late <= s0_late;
    s1_weight <= s0_weight;
    s1_pilot_re <= s0_pilot ? PilotW'(table_rdata_i.re) : '0;
    s1_pilot_im <= s0_pilot ? PilotW'(table_rdata_i.im) : '0;
    s1_angle <= s0_dphase + phase_t'((s0_ramp + 26'sd2) >>> 2) + {s0_centre, 8'd0};
  end

  // stage s2: weighted pilot into the rotator, shared with the reference job
  logic signed [PilotW-1:0] weighted_re, weighted_im;

  assign weighted_re = PilotW'(s1_weight) * s1_pilot_re;
  assign weighted_im = PilotW'(s1_weight) * s1_pilot_im;

  // reference bins, u = v - q'
  logic ref_bin_valid;
  cplx_t ref_bin;
  logic [1:0] ref_phase3_q;
  logic signed [9:0] ref_grid_q;
  logic ref_is_grid;

  assign ref_is_grid = ref_bin_valid && (ref_phase3_q == 2'd0) && (ref_grid_q >= 0) &&
                       (ref_grid_q < 10'sd256);

  logic rot_valid;
  logic signed [RotW-1:0] rot_x, rot_y;
  logic [15:0] rot_angle;
  logic [9:0] rot_side;
  logic out_valid;
  logic signed [RotW-1:0] out_x, out_y;
  logic [9:0] out_side;

  // reference bins are registered before the rotator, because the symbol macro's output
  // delay leaves no room for the pre-rotation in the same clock
  logic ref_rot_valid_q;
  cplx_t ref_rot_bin_q;
  phase_t ref_rot_angle_q;
  logic [7:0] ref_rot_grid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_rot_valid_q <= 1'b0;
    end else begin
      ref_rot_valid_q <= ref_run && ref_is_grid;
    end
  end

  always_ff @(posedge clk_i) begin
    ref_rot_bin_q   <= ref_bin;
    ref_rot_angle_q <= ZcAngle[ref_grid_q[7:0]];
    ref_rot_grid_q  <= ref_grid_q[7:0];
  end

  always_comb begin
    if (ref_run) begin
      rot_valid = ref_rot_valid_q;
      rot_x = RotW'(ref_rot_bin_q.re);
      rot_y = RotW'(ref_rot_bin_q.im);
      rot_angle = ref_rot_angle_q;
      rot_side = {2'b10, ref_rot_grid_q};
    end else begin
      rot_valid = s1_valid;
      rot_x = RotW'(weighted_re);
      rot_y = RotW'(weighted_im);
      rot_angle = s1_angle;
      rot_side = {1'b0, s1_late, 8'd0};
    end
  end

  iw_chest_cordic_pipe #(
      .Width(RotW),
      .SideW(10)
  ) u_rotator (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rot_valid),
      .x_i    (rot_x),
      .y_i    (rot_y),
      .angle_i(rot_angle),
      .side_i (rot_side),
      .valid_o(out_valid),
      .x_o    (out_x),
      .y_o    (out_y),
      .side_o (out_side)
  );

  // grid value from the early and late lanes
  logic signed [RotW-1:0] early_x_q, early_y_q;
  logic grid_push;
  logic signed [RotW:0] grid_sum_re, grid_sum_im;

  assign grid_push   = out_valid && !out_side[9] && out_side[8];
  assign grid_sum_re = (RotW + 1)'(early_x_q) + (RotW + 1)'(out_x) + (RotW + 1)'(2);
  assign grid_sum_im = (RotW + 1)'(early_y_q) + (RotW + 1)'(out_y) + (RotW + 1)'(2);

  always_ff @(posedge clk_i) begin
    if (out_valid && !out_side[9] && !out_side[8]) begin
      early_x_q <= out_x;
      early_y_q <= out_y;
    end
  end

  // frequency interpolation and the turn back by the set's centre
  logic fir_load, turn_load;
  cplx_t fir_h;

  assign fir_load  = run && (time_q >= TimeW'(FirAt - 1)) && (time_q < TimeW'(FirAt - 1 + NumActive + 1));
  assign turn_load = run && (time_q >= TimeW'(TurnAt));

  iw_chest_fir #(
      .GridW(GridValW)
  ) u_fir (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .set_i       (set_q),
      .correction_i(job_q.correction),
      .push_i      (grid_push),
      .grid_re_i   (GridValW'(grid_sum_re >>> 2)),
      .grid_im_i   (GridValW'(grid_sum_im >>> 2)),
      .load_i      (fir_load),
      .turn_i      (turn_load),
      .h_o         (fir_h)
  );

  // stored bins, word (v + 4) / 2 read one clock before v is needed
  logic data_read, ref_read;
  logic [SymWordAddrW-1:0] read_word;
  logic read_low_q, read_high_q;
  cplx_t high_q;
  cplx_t bin_now;

  assign data_read = run && (time_q >= TimeW'(ReadAt)) && (time_q <= TimeW'(ReadAt + NumActive)) &&
                     (time_q[0] == ReadParity);
  assign ref_read = ref_run && (time_q < TimeW'(2 * SlotWords)) && !time_q[0];
  assign read_word = ref_run ? SymWordAddrW'(time_q >> 1) : SymWordAddrW'(((time_q - TimeW'(ReadAt)) >> 1) + TimeW'(2));
  assign ram_re_o = data_read || ref_read;
  assign ram_addr_o = {job_q.carrier, slot_base(job_q.slot) + 11'(read_word)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_low_q  <= 1'b0;
      read_high_q <= 1'b0;
    end else begin
      read_low_q  <= ram_re_o;
      read_high_q <= read_low_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_low_q) begin
      high_q <= ram_rdata_i[SymWordW-1-:$bits(cplx_t)];
    end
  end

  assign bin_now = read_low_q ? ram_rdata_i[$bits(cplx_t)-1:0] : high_q;
  assign ref_bin_valid = ref_run && (read_low_q || read_high_q);
  assign ref_bin = bin_now;

  // reference grid counters from u = -4 - q'
  logic signed [5:0] ref_start_u;
  assign ref_start_u = -6'sd5 - 6'(job_q.bin_shift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_phase3_q <= '0;
      ref_grid_q   <= '0;
    end else if (!ref_run || !ref_bin_valid) begin
      if (!ref_run) begin
        // (u - 1) mod 3 and floor((u - 1) / 3) for u - 1 in -9 .. -1
        case (ref_start_u)
          -6'sd9: begin
            ref_phase3_q <= 2'd0;
            ref_grid_q   <= -10'sd3;
          end
          -6'sd8: begin
            ref_phase3_q <= 2'd1;
            ref_grid_q   <= -10'sd3;
          end
          -6'sd7: begin
            ref_phase3_q <= 2'd2;
            ref_grid_q   <= -10'sd3;
          end
          -6'sd6: begin
            ref_phase3_q <= 2'd0;
            ref_grid_q   <= -10'sd2;
          end
          -6'sd5: begin
            ref_phase3_q <= 2'd1;
            ref_grid_q   <= -10'sd2;
          end
          -6'sd4: begin
            ref_phase3_q <= 2'd2;
            ref_grid_q   <= -10'sd2;
          end
          -6'sd3: begin
            ref_phase3_q <= 2'd0;
            ref_grid_q   <= -10'sd1;
          end
          -6'sd2: begin
            ref_phase3_q <= 2'd1;
            ref_grid_q   <= -10'sd1;
          end
          default: begin
            ref_phase3_q <= 2'd2;
            ref_grid_q   <= -10'sd1;
          end
        endcase
      end
    end else if (ref_phase3_q == 2'd2) begin
      ref_phase3_q <= 2'd0;
      ref_grid_q   <= ref_grid_q + 1'b1;
    end else begin
      ref_phase3_q <= ref_phase3_q + 1'b1;
    end
  end

  // reference pilots: cordic gain removed, written one in three clocks
  logic signed [RotW+14:0] ref_scaled_re, ref_scaled_im;
  logic ref_out;

  assign ref_out = out_valid && out_side[9];
  assign ref_scaled_re = ((RotW + 15)'(out_x) * (RotW + 15)'(InvGain) + (RotW + 15)'(1 << 14)) >>> 15;
  assign ref_scaled_im = ((RotW + 15)'(out_y) * (RotW + 15)'(InvGain) + (RotW + 15)'(1 << 14)) >>> 15;

  function automatic logic signed [SampleW-1:0] saturate_ref(logic signed [RotW+14:0] value);
    if (value > (RotW + 15)'(2 ** (SampleW - 1) - 1)) begin
      return SampleW'(2 ** (SampleW - 1) - 1);
    end else if (value < -(RotW + 15)'(2 ** (SampleW - 1))) begin
      return SampleW'(-(2 ** (SampleW - 1)));
    end
    return SampleW'(value);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_we_o <= 1'b0;
    end else begin
      table_we_o <= ref_run && ref_out && job_current;
    end
  end

  always_ff @(posedge clk_i) begin
    table_waddr_o <= {job_q.carrier, job_q.frame[0], 1'b1, out_side[7:0]};
    table_wdata_o.re <= saturate_ref(ref_scaled_re);
    table_wdata_o.im <= saturate_ref(ref_scaled_im);
  end

  // slope sum over adjacent reference pilots
  cplx_t ref_prev_q;
  logic  ref_have_prev_q;
  logic  ref_prod_valid_q;
  logic signed [2*SampleW-1:0] ref_rr_q, ref_ii_q, ref_ir_q, ref_ri_q;
  logic signed [RefSumW-1:0] ref_acc_re_q, ref_acc_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_have_prev_q <= 1'b0;
      ref_prod_valid_q <= 1'b0;
      ref_acc_re_q <= '0;
      ref_acc_im_q <= '0;
    end else if (!ref_run) begin
      ref_have_prev_q <= 1'b0;
      ref_prod_valid_q <= 1'b0;
      ref_acc_re_q <= '0;
      ref_acc_im_q <= '0;
    end else begin
      ref_prod_valid_q <= table_we_o && ref_have_prev_q;
      if (table_we_o) begin
        ref_have_prev_q <= 1'b1;
      end
      if (ref_prod_valid_q) begin
        ref_acc_re_q <= ref_acc_re_q + RefSumW'(ref_rr_q) + RefSumW'(ref_ii_q);
        ref_acc_im_q <= ref_acc_im_q + RefSumW'(ref_ir_q) - RefSumW'(ref_ri_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_we_o) begin
      ref_prev_q <= table_wdata_o;
      ref_rr_q   <= (2 * SampleW)'(table_wdata_o.re) * (2 * SampleW)'(ref_prev_q.re);
      ref_ii_q   <= (2 * SampleW)'(table_wdata_o.im) * (2 * SampleW)'(ref_prev_q.im);
      ref_ir_q   <= (2 * SampleW)'(table_wdata_o.im) * (2 * SampleW)'(ref_prev_q.re);
      ref_ri_q   <= (2 * SampleW)'(table_wdata_o.re) * (2 * SampleW)'(ref_prev_q.im);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_sum_o <= '0;
    end else begin
      ref_sum_o.valid <= ref_run && (time_q == TimeW'(RefEnd)) && job_current;
      ref_sum_o.carrier <= job_q.carrier;
      ref_sum_o.epoch <= job_q.epoch;
      ref_sum_o.frame <= job_q.frame;
      ref_sum_o.win_offset <= job_q.win_offset;
      ref_sum_o.re <= CordicW'(ref_acc_re_q >>> 8);
      ref_sum_o.im <= CordicW'(ref_acc_im_q >>> 8);
    end
  end

  // pilot table reads
  assign table_re_o = issue_pilot;
  assign table_raddr_o = {
    job_q.carrier,
    job_q.frame[0],
    issue_late ? block_late_q[issue_r] : block_early_q[issue_r],
    slot_q[7:0]
  };

  // output counters and resource elements
  logic out_run;
  logic [VW-1:0] out_v_q;
  logic [1:0] out_d_q;
  logic [7:0] out_g_q;
  logic [3:0] out_cp_q;
  logic out_pilot;

  assign out_run = run && (time_q >= TimeW'(LoadAt)) && (time_q <= TimeW'(LoadAt + NumActive));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_v_q  <= '0;
      out_d_q  <= '0;
      out_g_q  <= '0;
      out_cp_q <= '0;
    end else if (!out_run) begin
      out_v_q  <= '0;
      out_d_q  <= 2'd2;
      out_g_q  <= '1;
      out_cp_q <= '0;
    end else begin
      out_v_q <= out_v_q + 1'b1;
      if (out_d_q == 2'd2) begin
        out_d_q <= '0;
        out_g_q <= out_g_q + 1'b1;
      end else begin
        out_d_q <= out_d_q + 1'b1;
      end
      if (out_v_q == ContPilotV[out_cp_q] && out_cp_q != 4'd15) begin
        out_cp_q <= out_cp_q + 1'b1;
      end
    end
  end

  assign out_pilot = ((out_d_q == 2'd0) && (out_g_q[1:0] == job_q.data_index[1:0]) &&
                      (out_v_q <= VW'(766))) || (out_v_q == ContPilotV[out_cp_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      re_o <= '0;
    end else begin
      re_o.valid <= out_run && (out_v_q != VW'(DcIndex));
      re_o.tag.carrier <= job_q.carrier;
      re_o.tag.epoch <= job_q.epoch;
      re_o.tag.kind <= SymD;
      re_o.tag.frame <= job_q.frame;
      re_o.tag.data_index <= job_q.data_index;
      re_o.tag.win_offset <= job_q.win_offset;
      re_o.tag.bin_shift <= job_q.bin_shift;
      re_o.tag.uncorrected <= job_q.uncorrected;
      re_o.tag.first <= out_v_q == '0;
      re_o.tag.last <= out_v_q == VW'(NumActive);
      re_o.v <= out_v_q;
      re_o.pilot <= out_pilot;
      re_o.stale <= job_stale_q;
      re_o.y <= bin_now;
      re_o.h <= fir_h;
      re_o.noise_var <= noise_q;
    end
  end

  `IW_ASSERT(read_on_read_phase_a, !ram_re_o || ram_read_phase_i)
  `IW_ASSERT(pop_only_idle_a, !job_pop_o || (state_q == StIdle))
  `IW_ASSERT_KNOWN(re_valid_known_a, re_o.valid)

endmodule
