module iw_chest_jobs_miter
  import iw_pkg::*;
  import iw_chest_pkg::*;
#(
    parameter int unsigned Victim = 0
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic        [NumCarriers-1:0]             restart_i,
    input epoch_t      [NumCarriers-1:0]             epoch_i,
    input sym_evt_t                                  start_i,
    input sym_done_t                                 done_i,
    input rsearch_t                                  rsearch_i,
    input logic                                      job_pop_i,
    input logic                                      ref_start_i,
    input carrier_t                                  ref_carrier_i,
    input logic        [     FrameW-1:0]             ref_frame_i,
    input carrier_t                                  look_carrier_i,
    input logic        [            1:0][FrameW-1:0] look_frame_i,
    input logic        [            1:0][       3:0] look_meta_i,
    input logic        [            1:0][       2:0] look_group_i,
    input logic        [      SlotW-1:0]             look_slot_i,
    input logic        [   DataIdxW-1:0]             victim_data_index_i,
    input logic signed [    WinOffW-1:0]             victim_win_offset_i,
    input bin_shift_t                                victim_bin_shift_i,
    input phase_t                                    victim_phase_i,
    input bin_shift_t                                victim_shift_i
);

  `include "iw_assert.svh"
  `include "iw_formal.svh"

  localparam carrier_t VictimCarrier = carrier_t'(Victim);

  // reset in the first clock only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk_i) rst_ni == started_q);

  // the engine pops only a valid head
  logic job_valid_a, job_valid_b;
  logic job_pop;

  assign job_pop = job_pop_i && job_valid_a;

  // copy b differs in the payload of the victim's events only
  sym_done_t done_b;
  rsearch_t  rsearch_b;

  always_comb begin
    done_b = done_i;
    rsearch_b = rsearch_i;
    if (done_i.info.carrier == VictimCarrier) begin
      done_b.info.data_index = victim_data_index_i;
      done_b.info.win_offset = victim_win_offset_i;
      done_b.info.bin_shift = victim_bin_shift_i;
      done_b.phase = victim_phase_i;
    end
    if (rsearch_i.carrier == VictimCarrier) begin
      rsearch_b.shift = victim_shift_i;
    end
  end

  job_t job_a, job_b;
  meta_t [1:0] meta_a, meta_b;
  stamp_t [1:0] stamp_a, stamp_b;
  logic slot_valid_a, slot_valid_b;
  logic [QueueLevelW-1:0] queue_max_a, queue_max_b;

  iw_chest_jobs u_a (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (restart_i),
      .epoch_i       (epoch_i),
      .start_i       (start_i),
      .done_i        (done_i),
      .rsearch_i     (rsearch_i),
      .job_valid_o   (job_valid_a),
      .job_o         (job_a),
      .job_pop_i     (job_pop),
      .ref_start_i   (ref_start_i),
      .ref_carrier_i (ref_carrier_i),
      .ref_frame_i   (ref_frame_i),
      .look_carrier_i({LookCopies{look_carrier_i}}),
      .look_frame_i  (look_frame_i),
      .look_meta_i   (look_meta_i),
      .look_group_i  (look_group_i),
      .meta_o        (meta_a),
      .stamp_o       (stamp_a),
      .look_slot_i   (look_slot_i),
      .slot_valid_o  (slot_valid_a),
      .queue_max_o   (queue_max_a)
  );

  iw_chest_jobs u_b (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (restart_i),
      .epoch_i       (epoch_i),
      .start_i       (start_i),
      .done_i        (done_b),
      .rsearch_i     (rsearch_b),
      .job_valid_o   (job_valid_b),
      .job_o         (job_b),
      .job_pop_i     (job_pop),
      .ref_start_i   (ref_start_i),
      .ref_carrier_i (ref_carrier_i),
      .ref_frame_i   (ref_frame_i),
      .look_carrier_i({LookCopies{look_carrier_i}}),
      .look_frame_i  (look_frame_i),
      .look_meta_i   (look_meta_i),
      .look_group_i  (look_group_i),
      .meta_o        (meta_b),
      .stamp_o       (stamp_b),
      .look_slot_i   (look_slot_i),
      .slot_valid_o  (slot_valid_b),
      .queue_max_o   (queue_max_b)
  );

  logic job_other, look_other;

  assign job_other  = job_valid_a && (job_a.carrier != VictimCarrier);
  assign look_other = look_carrier_i != VictimCarrier;

  `IW_CHECK(jobs_valid_same_a, (job_valid_a == job_valid_b) && (queue_max_a == queue_max_b))
  `IW_CHECK(jobs_isolated_a, job_other |-> (job_a == job_b))
  `IW_CHECK(
      jobs_lookup_isolated_a,
      look_other |-> ((meta_a == meta_b) && (stamp_a == stamp_b) && (slot_valid_a == slot_valid_b)))

  `IW_PROVE(jobs_valid_same_p, (job_valid_a == job_valid_b) && (queue_max_a == queue_max_b))
  `IW_PROVE(jobs_isolated_p, !job_other || (job_a == job_b))
  `IW_PROVE(
      jobs_lookup_isolated_p,
      !look_other || ((meta_a == meta_b) && (stamp_a == stamp_b) && (slot_valid_a == slot_valid_b)))

  // a job of another carrier reaches the head behind a job of the victim
  logic victim_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_seen_q <= 1'b0;
    end else if (job_valid_a && !job_other) begin
      victim_seen_q <= 1'b1;
    end
  end

  cover property (@(posedge clk_i) rst_ni && victim_seen_q && job_other);

endmodule
