module iw_chest_engine_miter
  import iw_pkg::*;
  import iw_chest_pkg::*;
#(
    parameter int unsigned Victim = 0
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input carrier_cfg_t [NumCarriers-1:0]             cfg_i,
    input epoch_t       [NumCarriers-1:0]             epoch_i,
    input logic         [NumCarriers-1:0][NoiseW-1:0] noise_var_i,
    input logic                                       job_valid_i,
    input job_t                                       job_i,
    input meta_t        [            1:0]             meta_i,
    input stamp_t       [            1:0]             stamp_i,
    input logic                                       slot_valid_i,
    input logic                                       ram_read_phase_i,
    input logic         [   SymWordW-1:0]             ram_rdata_i,
    input cplx_t                                      table_rdata_i,
    input logic         [   DataIdxW-1:0]             victim_data_index_i,
    input logic signed  [    WinOffW-1:0]             victim_win_offset_i,
    input bin_shift_t                                 victim_bin_shift_i,
    input logic         [            1:0]             victim_interp_set_i,
    input logic         [   DataIdxW-1:0]             victim_n_data_i,
    input logic         [     NoiseW-1:0]             victim_noise_var_i,
    input meta_t        [            1:0]             victim_meta_i,
    input stamp_t       [            1:0]             victim_stamp_i,
    input logic         [   SymWordW-1:0]             victim_ram_rdata_i,
    input cplx_t                                      victim_table_rdata_i
);

  `include "iw_assert.svh"
  `include "iw_formal.svh"

  localparam carrier_t VictimCarrier = carrier_t'(Victim);

  // the carrier sits above the 11-bit word offset of a symbol memory address and above the
  // frame, group and slot bits of a pilot table address
  localparam int unsigned RamCarrierAt = 11;
  localparam int unsigned TableCarrierAt = 10;

  // reset in the first clock only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk_i) rst_ni == started_q);

  // Copy b differs in the data of the victim, which are its job payload, settings, noise,
  // lookups and memory words. Slot validity, epochs and job kinds are shared, so both copies serve
  // the jobs at the same times.
  logic job_pop_a, job_pop_b;
  carrier_t [LookCopies-1:0] look_carrier_a, look_carrier_b;
  logic [1:0][FrameW-1:0] look_frame_a, look_frame_b;
  logic [1:0][3:0] look_meta_a, look_meta_b;
  logic [1:0][2:0] look_group_a, look_group_b;
  logic [SlotW-1:0] look_slot_a, look_slot_b;
  logic ref_start_a, ref_start_b;
  carrier_t ref_carrier_a, ref_carrier_b;
  logic [FrameW-1:0] ref_frame_a, ref_frame_b;
  logic ram_re_a, ram_re_b;
  logic [SymAddrW-1:0] ram_addr_a, ram_addr_b;
  logic table_re_a, table_re_b;
  logic [TableAddrW-1:0] table_raddr_a, table_raddr_b;
  logic table_we_a, table_we_b;
  logic [TableAddrW-1:0] table_waddr_a, table_waddr_b;
  cplx_t table_wdata_a, table_wdata_b;
  ref_sum_t ref_sum_a, ref_sum_b;
  re_t re_a, re_b;

  carrier_cfg_t [NumCarriers-1:0] cfg_b;
  logic [NumCarriers-1:0][NoiseW-1:0] noise_var_b;
  job_t job_b;
  meta_t [1:0] meta_b;
  stamp_t [1:0] stamp_b;
  logic [SymWordW-1:0] ram_rdata_b;
  cplx_t table_rdata_b;

  // memory words are read one clock after their address
  logic ram_victim_q, table_victim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_victim_q   <= 1'b0;
      table_victim_q <= 1'b0;
    end else begin
      ram_victim_q   <= ram_re_a && (ram_addr_a[RamCarrierAt+:CarrierW] == VictimCarrier);
      table_victim_q <= table_re_a && (table_raddr_a[TableCarrierAt+:CarrierW] == VictimCarrier);
    end
  end

  always_comb begin
    cfg_b = cfg_i;
    cfg_b[Victim].interp_set = victim_interp_set_i;
    cfg_b[Victim].n_data = victim_n_data_i;
    noise_var_b = noise_var_i;
    noise_var_b[Victim] = victim_noise_var_i;
    job_b = job_i;
    if (job_i.carrier == VictimCarrier) begin
      job_b.data_index = victim_data_index_i;
      job_b.win_offset = victim_win_offset_i;
      job_b.bin_shift  = victim_bin_shift_i;
    end
    meta_b = meta_i;
    if (look_carrier_b[LookMetaPhase0] == VictimCarrier) begin
      meta_b[0].phase = victim_meta_i[0].phase;
    end
    if (look_carrier_b[LookMetaWin0] == VictimCarrier) begin
      meta_b[0].win_offset = victim_meta_i[0].win_offset;
    end
    if (look_carrier_b[LookMetaPhase1] == VictimCarrier) begin
      meta_b[1].phase = victim_meta_i[1].phase;
    end
    if (look_carrier_b[LookMetaWin1] == VictimCarrier) begin
      meta_b[1].win_offset = victim_meta_i[1].win_offset;
    end
    stamp_b = stamp_i;
    if (look_carrier_b[LookStamp0] == VictimCarrier) begin
      stamp_b[0] = victim_stamp_i[0];
    end
    if (look_carrier_b[LookStamp1] == VictimCarrier) begin
      stamp_b[1] = victim_stamp_i[1];
    end
    ram_rdata_b   = ram_victim_q ? victim_ram_rdata_i : ram_rdata_i;
    table_rdata_b = table_victim_q ? victim_table_rdata_i : table_rdata_i;
  end

  iw_chest_engine u_a (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .epoch_i         (epoch_i),
      .noise_var_i     (noise_var_i),
      .job_valid_i     (job_valid_i),
      .job_i           (job_i),
      .job_pop_o       (job_pop_a),
      .look_carrier_o  (look_carrier_a),
      .look_frame_o    (look_frame_a),
      .look_meta_o     (look_meta_a),
      .look_group_o    (look_group_a),
      .meta_i          (meta_i),
      .stamp_i         (stamp_i),
      .look_slot_o     (look_slot_a),
      .slot_valid_i    (slot_valid_i),
      .ref_start_o     (ref_start_a),
      .ref_carrier_o   (ref_carrier_a),
      .ref_frame_o     (ref_frame_a),
      .ram_read_phase_i(ram_read_phase_i),
      .ram_re_o        (ram_re_a),
      .ram_addr_o      (ram_addr_a),
      .ram_rdata_i     (ram_rdata_i),
      .table_re_o      (table_re_a),
      .table_raddr_o   (table_raddr_a),
      .table_rdata_i   (table_rdata_i),
      .table_we_o      (table_we_a),
      .table_waddr_o   (table_waddr_a),
      .table_wdata_o   (table_wdata_a),
      .ref_sum_o       (ref_sum_a),
      .re_o            (re_a)
  );

  iw_chest_engine u_b (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_b),
      .epoch_i         (epoch_i),
      .noise_var_i     (noise_var_b),
      .job_valid_i     (job_valid_i),
      .job_i           (job_b),
      .job_pop_o       (job_pop_b),
      .look_carrier_o  (look_carrier_b),
      .look_frame_o    (look_frame_b),
      .look_meta_o     (look_meta_b),
      .look_group_o    (look_group_b),
      .meta_i          (meta_b),
      .stamp_i         (stamp_b),
      .look_slot_o     (look_slot_b),
      .slot_valid_i    (slot_valid_i),
      .ref_start_o     (ref_start_b),
      .ref_carrier_o   (ref_carrier_b),
      .ref_frame_o     (ref_frame_b),
      .ram_read_phase_i(ram_read_phase_i),
      .ram_re_o        (ram_re_b),
      .ram_addr_o      (ram_addr_b),
      .ram_rdata_i     (ram_rdata_b),
      .table_re_o      (table_re_b),
      .table_raddr_o   (table_raddr_b),
      .table_rdata_i   (table_rdata_b),
      .table_we_o      (table_we_b),
      .table_waddr_o   (table_waddr_b),
      .table_wdata_o   (table_wdata_b),
      .ref_sum_o       (ref_sum_b),
      .re_o            (re_b)
  );

  logic timing_same, read_other, write_other, re_other, sum_other;

  assign timing_same = (job_pop_a == job_pop_b) && (ref_start_a == ref_start_b) &&
                       (ref_carrier_a == ref_carrier_b) && (ref_frame_a == ref_frame_b) &&
                       (ram_re_a == ram_re_b) && (ram_addr_a == ram_addr_b) &&
                       (re_a.valid == re_b.valid) &&
                       (ref_sum_a.valid == ref_sum_b.valid);
  assign read_other = table_raddr_a[TableCarrierAt+:CarrierW] != VictimCarrier;
  assign write_other = table_waddr_a[TableCarrierAt+:CarrierW] != VictimCarrier;
  assign re_other = re_a.valid && (re_a.tag.carrier != VictimCarrier);
  assign sum_other = ref_sum_a.valid && (ref_sum_a.carrier != VictimCarrier);

  `IW_CHECK(engine_timing_same_a, timing_same)
  `IW_CHECK(
      engine_read_isolated_a,
      read_other |-> ((table_re_a == table_re_b) && (!table_re_a || (table_raddr_a == table_raddr_b))))
  `IW_CHECK(
      engine_write_isolated_a,
      write_other |-> ((table_we_a == table_we_b) && (!table_we_a || ((table_waddr_a == table_waddr_b) && (table_wdata_a == table_wdata_b)))))
  `IW_CHECK(engine_re_isolated_a, re_other |-> (re_a == re_b))
  `IW_CHECK(engine_sum_isolated_a, sum_other |-> (ref_sum_a == ref_sum_b))

  `IW_PROVE(engine_timing_same_p, timing_same)
  `IW_PROVE(
      engine_read_isolated_p,
      !read_other || ((table_re_a == table_re_b) && (!table_re_a || (table_raddr_a == table_raddr_b))))
  `IW_PROVE(
      engine_write_isolated_p,
      !write_other || ((table_we_a == table_we_b) && (!table_we_a || ((table_waddr_a == table_waddr_b) && (table_wdata_a == table_wdata_b)))))
  `IW_PROVE(engine_re_isolated_p, !re_other || (re_a == re_b))
  `IW_PROVE(engine_sum_isolated_p, !sum_other || (ref_sum_a == ref_sum_b))

  // another carrier reads and writes its pilots
  cover property (@(posedge clk_i) rst_ni && read_other && table_re_a);
  cover property (@(posedge clk_i) rst_ni && write_other && table_we_a);

endmodule
