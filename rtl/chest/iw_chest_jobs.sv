module iw_chest_jobs
  import iw_pkg::*;
  import iw_chest_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic      [NumCarriers-1:0]             restart_i,
    input  epoch_t    [NumCarriers-1:0]             epoch_i,
    input  sym_evt_t                                start_i,
    input  sym_done_t                               done_i,
    input  rsearch_t                                rsearch_i,
    // queue head
    output logic                                    job_valid_o,
    output job_t                                    job_o,
    input  logic                                    job_pop_i,
    // reference job start sets the reference stamps
    input  logic                                    ref_start_i,
    input  carrier_t                                ref_carrier_i,
    input  logic      [     FrameW-1:0]             ref_frame_i,
    // lookups for the job setup
    input  carrier_t  [ LookCopies-1:0]             look_carrier_i,
    input  logic      [            1:0][FrameW-1:0] look_frame_i,
    input  logic      [            1:0][       3:0] look_meta_i,
    input  logic      [            1:0][       2:0] look_group_i,
    output meta_t     [            1:0]             meta_o,
    output stamp_t    [            1:0]             stamp_o,
    input  logic      [      SlotW-1:0]             look_slot_i,
    output logic                                    slot_valid_o,
    output logic      [QueueLevelW-1:0]             queue_max_o
);

  `include "iw_assert.svh"

  // per carrier: symbol phases and offsets, group stamps, slots
  meta_t meta_q[NumCarriers][2][MetaDepth];
  stamp_t stamp_q[NumCarriers][2][2][4];
  logic [NumSlots-1:0] slot_valid_q[NumCarriers];

  // trigger delay line, three positions per carrier
  typedef struct packed {
    logic valid;
    job_t job;
  } line_t;

  line_t line_q[NumCarriers][3];

  // last written r per carrier
  typedef struct packed {
    logic valid;
    epoch_t epoch;
    logic [FrameW-1:0] frame;
    logic [SlotW-1:0] slot;
    logic signed [WinOffW-1:0] win_offset;
  } last_ref_t;

  last_ref_t last_ref_q[NumCarriers];

  logic done_ok;
  sym_info_t done_info;
  job_t done_job;
  line_t line_out;

  assign done_info = done_i.info;
  assign done_ok = done_i.valid && (done_info.epoch == epoch_i[done_info.carrier]) &&
                   !restart_i[done_info.carrier];
  assign line_out = line_q[done_info.carrier][2];

  always_comb begin
    done_job = '0;
    done_job.ref_job = 1'b0;
    done_job.carrier = done_info.carrier;
    done_job.epoch = done_info.epoch;
    done_job.frame = done_info.frame;
    done_job.data_index = done_info.data_index;
    done_job.slot = done_info.slot;
    done_job.win_offset = done_info.win_offset;
    done_job.bin_shift = done_info.bin_shift;
    done_job.uncorrected = done_info.uncorrected;
  end

  // data trigger when position p + 3 is written
  logic data_push;
  job_t data_job;

  assign data_push = done_ok && line_out.valid;

  // a window placed before r's correction is interpolated as if placed from r's measurement
  place_t data_place;
  logic signed [WinOffW-1:0] place_diff;
  logic signed [CorrectionW-1:0] place_step;

  assign data_place = done_i.place[line_out.job.frame[0]];
  assign place_diff = data_place.offset - line_out.job.win_offset;
  assign place_step = CorrectionW'((place_diff + WinOffW'(1 << (WinOffFracW - 1))) >>> WinOffFracW);

  always_comb begin
    data_job = line_out.job;
    data_job.correction = '0;
    if (line_out.job.uncorrected && data_place.valid && (data_place.frame == line_out.job.frame)) begin
      data_job.correction = place_step;
    end
  end

  // reference trigger
  logic ref_hit;
  job_t ref_job;
  logic ref_pending_q;
  job_t ref_pending_job_q;
  last_ref_t ref_entry;

  assign ref_entry = last_ref_q[rsearch_i.carrier];
  assign ref_hit = rsearch_i.valid && rsearch_i.pass && ref_entry.valid &&
                   (rsearch_i.epoch == epoch_i[rsearch_i.carrier]) &&
                   (ref_entry.epoch == rsearch_i.epoch) && (ref_entry.frame == rsearch_i.frame) &&
                   !restart_i[rsearch_i.carrier];

  always_comb begin
    ref_job = '0;
    ref_job.ref_job = 1'b1;
    ref_job.carrier = rsearch_i.carrier;
    ref_job.epoch = rsearch_i.epoch;
    ref_job.frame = rsearch_i.frame;
    ref_job.slot = ref_entry.slot;
    ref_job.win_offset = ref_entry.win_offset;
    ref_job.bin_shift = rsearch_i.shift;
  end

  // queue
  job_t queue_q[QueueDepth];
  logic [QueueDepth-1:0] queue_live_q;
  logic [QueuePtrW-1:0] head_q, tail_q;
  logic [QueuePtrW:0] count_q;
  logic push;
  job_t push_job;
  logic ref_from_pending;
  logic full;

  assign full = count_q == (QueuePtrW + 1)'(QueueDepth);
  assign ref_from_pending = ref_pending_q && !data_push;
  assign push = (data_push || ref_from_pending) && !full;
  assign push_job = data_push ? data_job : ref_pending_job_q;

  assign job_valid_o = (count_q != '0) && queue_live_q[head_q];
  assign job_o = queue_q[head_q];

  logic pop;
  assign pop = (count_q != '0) && (job_pop_i || !queue_live_q[head_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_pending_q <= 1'b0;
      ref_pending_job_q <= '0;
    end else begin
      if (ref_hit) begin
        ref_pending_q <= 1'b1;
        ref_pending_job_q <= ref_job;
      end else if (ref_from_pending && !full) begin
        ref_pending_q <= 1'b0;
      end
      if (ref_pending_q && restart_i[ref_pending_job_q.carrier]) begin
        ref_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      queue_live_q <= '0;
      queue_max_o <= '0;
      for (int q = 0; q < QueueDepth; q++) begin
        queue_q[q] <= '0;
      end
    end else begin
      if (push) begin
        queue_q[tail_q] <= push_job;
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (QueuePtrW + 1)'(push) - (QueuePtrW + 1)'(pop);
      for (int q = 0; q < QueueDepth; q++) begin
        if (restart_i[queue_q[q].carrier]) begin
          queue_live_q[q] <= 1'b0;
        end
      end
      if (push) begin
        queue_live_q[tail_q] <= !restart_i[push_job.carrier];
      end
      if ((QueueLevelW)'(count_q) > queue_max_o) begin
        queue_max_o <= QueueLevelW'(count_q);
      end
    end
  end

  // symbol bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCarriers; c++) begin
        slot_valid_q[c] <= '0;
        last_ref_q[c]   <= '0;
        for (int p = 0; p < 3; p++) begin
          line_q[c][p] <= '0;
        end
        for (int f = 0; f < 2; f++) begin
          for (int b = 0; b < 2; b++) begin
            for (int r = 0; r < 4; r++) begin
              stamp_q[c][f][b][r] <= '0;
            end
          end
        end
      end
    end else begin
      if (start_i.valid && (start_i.info.kind != SymS)) begin
        slot_valid_q[start_i.info.carrier][start_i.info.slot] <= 1'b0;
      end
      if (done_ok) begin
        line_q[done_info.carrier][0].valid <= done_info.kind == SymD;
        line_q[done_info.carrier][0].job <= done_job;
        line_q[done_info.carrier][1] <= line_q[done_info.carrier][0];
        line_q[done_info.carrier][2] <= line_q[done_info.carrier][1];
        if (done_info.kind != SymS) begin
          slot_valid_q[done_info.carrier][done_info.slot] <= 1'b1;
        end
        if (done_info.kind == SymR) begin
          last_ref_q[done_info.carrier].valid <= 1'b1;
          last_ref_q[done_info.carrier].epoch <= done_info.epoch;
          last_ref_q[done_info.carrier].frame <= done_info.frame;
          last_ref_q[done_info.carrier].slot <= done_info.slot;
          last_ref_q[done_info.carrier].win_offset <= done_info.win_offset;
        end
        if (done_info.kind == SymD) begin
          stamp_q[done_info.carrier][done_info.frame[0]][done_info.data_index[2]][done_info.data_index[1:0]] <=
              '{
              valid: 1'b1,
              frame: done_info.frame,
              block: BlockW'(done_info.data_index[7:2]) + 1'b1
          };
        end
      end
      if (ref_start_i) begin
        for (int r = 0; r < 4; r++) begin
          stamp_q[ref_carrier_i][ref_frame_i[0]][1][r] <= '{
              valid: 1'b1,
              frame: ref_frame_i,
              block: '0
          };
        end
      end
      for (int c = 0; c < NumCarriers; c++) begin
        if (restart_i[c]) begin
          slot_valid_q[c] <= '0;
          last_ref_q[c].valid <= 1'b0;
          for (int p = 0; p < 3; p++) begin
            line_q[c][p].valid <= 1'b0;
          end
          for (int f = 0; f < 2; f++) begin
            for (int b = 0; b < 2; b++) begin
              for (int r = 0; r < 4; r++) begin
                stamp_q[c][f][b][r].valid <= 1'b0;
              end
            end
          end
        end
      end
    end
  end

  // phases and offsets; data symbols at m mod 8, r at entry 8
  always_ff @(posedge clk_i) begin
    if (done_ok && (done_info.kind != SymS)) begin
      meta_q[done_info.carrier][done_info.frame[0]][(done_info.kind == SymR) ? 4'(MetaRef) :
          {1'b0, done_info.data_index[2:0]}] <= '{
          phase: done_i.phase,
          win_offset: done_info.win_offset,
          seg: done_i.seg
      };
    end
  end

  // lookups
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      stamp_o[l] = stamp_q[look_carrier_i[LookStamp0+l]][look_frame_i[l][0]][look_group_i[l][2]][look_group_i[l][1:0]];
    end
  end
  assign meta_o[0].phase = meta_q[look_carrier_i[LookMetaPhase0]][look_frame_i[0][0]][look_meta_i[0]].phase;
  assign meta_o[0].win_offset =
      meta_q[look_carrier_i[LookMetaWin0]][look_frame_i[0][0]][look_meta_i[0]].win_offset;
  assign meta_o[1].phase = meta_q[look_carrier_i[LookMetaPhase1]][look_frame_i[1][0]][look_meta_i[1]].phase;
  assign meta_o[1].win_offset =
      meta_q[look_carrier_i[LookMetaWin1]][look_frame_i[1][0]][look_meta_i[1]].win_offset;
  assign meta_o[0].seg = meta_q[look_carrier_i[LookMetaPhase0]][look_frame_i[0][0]][look_meta_i[0]].seg;
  assign meta_o[1].seg = meta_q[look_carrier_i[LookMetaPhase1]][look_frame_i[1][0]][look_meta_i[1]].seg;
  assign slot_valid_o = slot_valid_q[look_carrier_i[LookSlot]][look_slot_i];

  `IW_ASSERT(queue_no_overflow_a, !((data_push || ref_from_pending) && full))
  `IW_ASSERT(queue_count_a, count_q <= (QueuePtrW + 1)'(QueueDepth))
  `IW_ASSERT(ref_pending_no_overwrite_a,
             !(ref_hit && ref_pending_q && !(ref_from_pending && !full)))
  `IW_ASSERT(pop_needs_entry_a, !job_pop_i || job_valid_o)
  `IW_ASSERT_KNOWN(queue_count_known_a, count_q)

endmodule
