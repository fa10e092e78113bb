module iw_eq_buffer_prove
  import iw_pkg::*;
#(
    parameter int unsigned Depth = 16,
    parameter bit CheckOrder = 1'b1
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      reserve_i,
    input carrier_t                  desc_carrier_i,
    input logic       [  FrameW-1:0] desc_frame_i,
    input logic       [DataIdxW-1:0] desc_data_index_i,
    input logic                      desc_gap_i,
    input logic                      valid_i,
    input axis_data_t                data_i,
    input logic                      m_axis_tready_i
);

  `include "iw_assert.svh"
  `include "iw_formal.svh"

  localparam int unsigned FillW = $clog2(Depth) + 1;
  localparam int unsigned ShadowDepth = 5;

  typedef struct packed {
    logic gap;
    logic [DataIdxW-1:0] data_index;
    logic [FrameW-1:0] frame;
    carrier_t carrier;
  } shadow_t;

  // reset in the first clock only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk_i) rst_ni == started_q);

  logic space;
  logic reserve;
  logic valid;
  logic tvalid;
  logic [AxisDataW-1:0] tdata;
  axis_user_t tuser;
  logic tlast;
  logic [NumCarriers-1:0] delivered;

  iw_eq_buffer #(
      .Depth(Depth)
  ) u_buffer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reserve_i        (reserve),
      .desc_carrier_i   (desc_carrier_i),
      .desc_frame_i     (desc_frame_i),
      .desc_data_index_i(desc_data_index_i),
      .desc_gap_i       (desc_gap_i),
      .space_o          (space),
      .valid_i          (valid),
      .data_i           (data_i),
      .m_axis_tvalid_o  (tvalid),
      .m_axis_tready_i  (m_axis_tready_i),
      .m_axis_tdata_o   (tdata),
      .m_axis_tuser_o   (tuser),
      .m_axis_tlast_o   (tlast),
      .delivered_o      (delivered)
  );

  // admission as iw_eq does it, and no re without an admitted symbol
  logic [FillW-1:0] owed_q;

  assign reserve = reserve_i && space;
  assign valid   = valid_i && (owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (reserve ? FillW'(NumActive) : '0) - FillW'(valid);
    end
  end

  // admitted symbols in order, removed at their last beat
  shadow_t shadow_q[ShadowDepth];
  logic [2:0] shadow_count_q;
  logic [9:0] beat_q;
  logic beat;
  logic [VW-1:0] expected_v;
  shadow_t head;

  assign beat = tvalid && m_axis_tready_i;
  assign expected_v = VW'(beat_q) + VW'(beat_q >= 10'(DcIndex));
  assign head = shadow_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_count_q <= '0;
      beat_q <= '0;
    end else begin
      shadow_count_q <= shadow_count_q + 3'(reserve) - 3'(beat && tlast);
      if (beat) begin
        beat_q <= tlast ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat && tlast) begin
      for (int i = 0; i < ShadowDepth - 1; i++) begin
        shadow_q[i] <= shadow_q[i+1];
      end
    end
    if (reserve) begin
      shadow_q[3'(shadow_count_q)-3'(beat&&tlast)] <= '{
          gap: desc_gap_i,
          data_index: desc_data_index_i,
          frame: desc_frame_i,
          carrier: desc_carrier_i
      };
    end
  end

  logic [FillW+1:0] held;
  logic [FillW+1:0] queued;

  assign held = (FillW + 2)'(owed_q) + (FillW + 2)'(2 * u_buffer.words_q) + (FillW + 2)'(u_buffer.half_q);
  assign queued = (FillW + 2)'(NumActive * u_buffer.desc_count_q) - (FillW + 2)'(u_buffer.rd_idx_q);

  // helper invariants for the induction
  logic [1:0] desc_span;
  assign desc_span = u_buffer.desc_wr_q - u_buffer.desc_rd_q;

  `IW_PROVE(desc_count_range_p, u_buffer.desc_count_q <= 3'd3)
  `IW_PROVE(desc_pointers_p, desc_span == u_buffer.desc_count_q[1:0])
  `IW_PROVE(
      read_index_p,
      !u_buffer.rd_idx_q[0] && (u_buffer.rd_idx_q <= 10'(NumActive - 2)) && ((u_buffer.desc_count_q != '0) || (u_buffer.rd_idx_q == '0)))
  `IW_PROVE(out_space_p, (32'(u_buffer.out_count_q) + 2 * 32'(u_buffer.flight_q)) <= 4)

  `IW_CHECK(reserve_conserved_a, (FillW + 2)'(u_buffer.reserved_q) == held)
  `IW_CHECK(reserve_per_symbol_a, (FillW + 2)'(u_buffer.reserved_q) == queued)
  `IW_CHECK(desc_no_overflow_a, reserve |-> (u_buffer.desc_count_q < 3'd4) || u_buffer.desc_pop)
  `IW_PROVE(reserve_conserved_p, (FillW + 2)'(u_buffer.reserved_q) == held)
  `IW_PROVE(reserve_per_symbol_p, (FillW + 2)'(u_buffer.reserved_q) == queued)
  `IW_PROVE(desc_no_overflow_p, !reserve || (u_buffer.desc_count_q < 3'd4) || u_buffer.desc_pop)
  if (CheckOrder) begin : g_order
    `IW_CHECK(beat_admitted_a, tvalid |-> (shadow_count_q != '0))
    `IW_CHECK(last_on_symbol_end_a, tvalid |-> (tlast == (beat_q == 10'(NumActive - 1))))
    `IW_CHECK(v_in_order_a, tvalid |-> (tuser.v == expected_v))
    `IW_CHECK(symbol_order_a,
              tvalid |-> ((tuser.carrier == head.carrier) && (tuser.frame == head.frame)
                                         && (tuser.data_index == head.data_index) && (tuser.gap == head.gap)))

    `IW_PROVE(beat_admitted_p, !tvalid || (shadow_count_q != '0))
    `IW_PROVE(last_on_symbol_end_p, !tvalid || (tlast == (beat_q == 10'(NumActive - 1))))
    `IW_PROVE(v_in_order_p, !tvalid || (tuser.v == expected_v))
    `IW_PROVE(symbol_order_p,
              !tvalid || ((tuser.carrier == head.carrier) && (tuser.frame == head.frame)
                                        && (tuser.data_index == head.data_index) && (tuser.gap == head.gap)))

  end

  cover property (@(posedge clk_i) rst_ni && beat && tlast && (shadow_count_q == 3'd2));

endmodule
