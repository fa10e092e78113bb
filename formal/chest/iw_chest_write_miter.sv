module iw_chest_write_miter
  import iw_pkg::*;
  import iw_chest_pkg::*;
#(
    parameter int unsigned Victim = 0
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input bin_t                          bin_i,
    input epoch_t      [NumCarriers-1:0] epoch_i,
    input cplx_t                         victim_data_i,
    input logic        [     FrameW-1:0] victim_frame_i,
    input logic        [   DataIdxW-1:0] victim_data_index_i,
    input logic signed [    WinOffW-1:0] victim_win_offset_i,
    input bin_shift_t                    victim_bin_shift_i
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

  logic write_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_phase_q <= 1'b0;
    end else begin
      write_phase_q <= !write_phase_q;
    end
  end

  // copy b differs in the payload of the victim carrier's bins only
  bin_t bin_b;

  always_comb begin
    bin_b = bin_i;
    if (bin_i.tag.carrier == VictimCarrier) begin
      bin_b.data = victim_data_i;
      bin_b.tag.frame = victim_frame_i;
      bin_b.tag.data_index = victim_data_index_i;
      bin_b.tag.win_offset = victim_win_offset_i;
      bin_b.tag.bin_shift = victim_bin_shift_i;
    end
  end

  sym_evt_t start_a, start_b, done_a, done_b;
  cp_evt_t cp_a, cp_b;
  capture_t capture_a, capture_b;
  logic we_a, we_b;
  logic [SymAddrW-1:0] addr_a, addr_b;
  logic [SymWordW-1:0] wdata_a, wdata_b;
  logic pilot_a, pilot_b;
  logic [TableAddrW-1:0] pilot_addr_a, pilot_addr_b;
  cplx_t pilot_data_a, pilot_data_b;

  iw_chest_write u_a (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bin_i            (bin_i),
      .epoch_i          (epoch_i),
      .ram_write_phase_i(write_phase_q),
      .start_o          (start_a),
      .done_o           (done_a),
      .cp_o             (cp_a),
      .capture_o        (capture_a),
      .ram_we_o         (we_a),
      .ram_addr_o       (addr_a),
      .ram_wdata_o      (wdata_a),
      .pilot_valid_o    (pilot_a),
      .pilot_addr_o     (pilot_addr_a),
      .pilot_data_o     (pilot_data_a)
  );

  iw_chest_write u_b (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bin_i            (bin_b),
      .epoch_i          (epoch_i),
      .ram_write_phase_i(write_phase_q),
      .start_o          (start_b),
      .done_o           (done_b),
      .cp_o             (cp_b),
      .capture_o        (capture_b),
      .ram_we_o         (we_b),
      .ram_addr_o       (addr_b),
      .ram_wdata_o      (wdata_b),
      .pilot_valid_o    (pilot_b),
      .pilot_addr_o     (pilot_addr_b),
      .pilot_data_o     (pilot_data_b)
  );

  // carrier of the symbol behind the continual pilot outputs
  carrier_t cp_carrier_q;

  always_ff @(posedge clk_i) begin
    cp_carrier_q <= u_a.info_now.carrier;
  end

  logic start_other, done_other, cp_other, word_other, pilot_other;

  assign start_other = start_a.valid && (start_a.info.carrier != VictimCarrier);
  assign done_other = done_a.valid && (done_a.info.carrier != VictimCarrier);
  assign cp_other = (cp_carrier_q != VictimCarrier)
      && (cp_a.valid || cp_b.valid || capture_a.valid || capture_b.valid);
  assign word_other = (we_a && (addr_a[SymAddrW-1-:CarrierW] != VictimCarrier))
      || (we_b && (addr_b[SymAddrW-1-:CarrierW] != VictimCarrier));
  assign pilot_other = (pilot_a && (pilot_addr_a[TableAddrW-1-:CarrierW] != VictimCarrier))
      || (pilot_b && (pilot_addr_b[TableAddrW-1-:CarrierW] != VictimCarrier));

  `IW_CHECK(start_isolated_a, start_other |-> (start_a == start_b))
  `IW_CHECK(done_isolated_a, done_other |-> (done_a == done_b))
  `IW_CHECK(cp_isolated_a, cp_other |-> ((cp_a == cp_b) && (capture_a == capture_b)))
  `IW_CHECK(word_isolated_a,
            word_other |-> ((we_a == we_b) && (addr_a == addr_b) && (wdata_a == wdata_b)))
  `IW_CHECK(
      pilot_isolated_a,
      pilot_other |-> ((pilot_a == pilot_b) && (pilot_addr_a == pilot_addr_b) && (pilot_data_a == pilot_data_b)))

  `IW_PROVE(start_isolated_p, !start_other || (start_a == start_b))
  `IW_PROVE(done_isolated_p, !done_other || (done_a == done_b))
  `IW_PROVE(cp_isolated_p, !cp_other || ((cp_a == cp_b) && (capture_a == capture_b)))
  `IW_PROVE(word_isolated_p,
            !word_other || ((we_a == we_b) && (addr_a == addr_b) && (wdata_a == wdata_b)))
  `IW_PROVE(
      pilot_isolated_p,
      !pilot_other || ((pilot_a == pilot_b) && (pilot_addr_a == pilot_addr_b) && (pilot_data_a == pilot_data_b)))

endmodule
