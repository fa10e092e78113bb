module iw_eq_buffer
  import iw_pkg::*;
#(
    parameter int unsigned Depth = 2048
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         reserve_i,
    input  carrier_t                     desc_carrier_i,
    input  logic       [     FrameW-1:0] desc_frame_i,
    input  logic       [   DataIdxW-1:0] desc_data_index_i,
    input  logic                         desc_gap_i,
    output logic                         space_o,
    input  logic                         valid_i,
    input  axis_data_t                   data_i,
    output logic                         m_axis_tvalid_o,
    input  logic                         m_axis_tready_i,
    output logic       [  AxisDataW-1:0] m_axis_tdata_o,
    output logic       [  AxisUserW-1:0] m_axis_tuser_o,
    output logic                         m_axis_tlast_o,
    output logic       [NumCarriers-1:0] delivered_o
);

  `include "iw_assert.svh"

  localparam int unsigned Words = Depth / 2;
  localparam int unsigned WordW = 2 * AxisDataW;
  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned FillW = $clog2(Depth) + 1;
  localparam int unsigned WordCountW = AddrW + 1;
  localparam int unsigned IdxW = VW;
  localparam int unsigned DescDepth = 4;
  localparam int unsigned DescPtrW = 2;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutPtrW = 2;
  localparam logic [FillW-1:0] SymbolRes = FillW'(NumActive);
  localparam logic [FillW-1:0] AdmitLimit = FillW'(Depth - NumActive);
  localparam logic [IdxW-1:0] LastPair = IdxW'(NumActive - 2);
  localparam logic [IdxW-1:0] DcIdx = IdxW'(DcIndex);

  typedef struct packed {
    carrier_t carrier;
    logic [FrameW-1:0] frame;
    logic [DataIdxW-1:0] data_index;
    logic gap;
  } desc_t;

  typedef struct packed {
    logic last;
    axis_user_t user;
  } tag_entry_t;

  typedef struct packed {
    logic last;
    axis_user_t user;
    axis_data_t data;
  } out_entry_t;

  // reservation
  logic [FillW-1:0] reserved_q;
  logic read_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + (reserve_i ? SymbolRes : '0) - (read_go ? FillW'(2) : '0);
    end
  end

  assign space_o = (reserved_q <= AdmitLimit);

  // pairs into words; a write takes the port whenever it is needed
  logic half_q;
  axis_data_t half_data_q;
  logic [AddrW-1:0] wr_addr_q;
  logic ram_we;

  assign ram_we = valid_i && half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
      wr_addr_q <= '0;
    end else begin
      if (valid_i) begin
        half_q <= !half_q;
      end
      if (ram_we) begin
        wr_addr_q <= wr_addr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i && !half_q) begin
      half_data_q <= data_i;
    end
  end

  // descriptor queue
  desc_t desc_q[DescDepth];
  logic [DescPtrW-1:0] desc_wr_q;
  logic [DescPtrW-1:0] desc_rd_q;
  logic [DescPtrW:0] desc_count_q;
  logic desc_pop;
  desc_t head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_wr_q <= '0;
      desc_rd_q <= '0;
      desc_count_q <= '0;
    end else begin
      if (reserve_i) begin
        desc_wr_q <= desc_wr_q + 1'b1;
      end
      if (desc_pop) begin
        desc_rd_q <= desc_rd_q + 1'b1;
      end
      desc_count_q <= desc_count_q + (DescPtrW + 1)'(reserve_i) - (DescPtrW + 1)'(desc_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (reserve_i) begin
      desc_q[desc_wr_q] <= '{
          carrier: desc_carrier_i,
          frame: desc_frame_i,
          data_index: desc_data_index_i,
          gap: desc_gap_i
      };
    end
  end

  assign head = desc_q[desc_rd_q];

  // read side
  logic [WordCountW-1:0] words_q;
  logic [AddrW-1:0] rd_addr_q;
  logic [IdxW-1:0] rd_idx_q;
  logic [OutPtrW:0] out_count_q;
  logic flight_q;
  tag_entry_t flight0_q;
  tag_entry_t flight1_q;
  logic [WordW-1:0] rdata;
  logic [IdxW-1:0] v0;
  logic [IdxW-1:0] v1;
  logic pilot0;
  logic pilot1;
  logic skip_dc;

  assign read_go = !ram_we && (words_q != '0)
      && ((out_count_q + (OutPtrW + 1)'({flight_q, 1'b0})) <= (OutPtrW + 1)'(OutDepth - 2));
  assign desc_pop = read_go && (rd_idx_q == LastPair);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q   <= '0;
      rd_addr_q <= '0;
      rd_idx_q  <= '0;
      flight_q  <= 1'b0;
    end else begin
      words_q  <= words_q + WordCountW'(ram_we) - WordCountW'(read_go);
      flight_q <= read_go;
      if (read_go) begin
        rd_addr_q <= rd_addr_q + 1'b1;
        rd_idx_q  <= desc_pop ? '0 : rd_idx_q + IdxW'(2);
      end
    end
  end

  iw_ram_1p #(
      .Depth(Words),
      .Width(WordW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_we || read_go),
      .we_i   (ram_we),
      .addr_i (ram_we ? wr_addr_q : rd_addr_q),
      .wdata_i({data_i, half_data_q}),
      .rdata_o(rdata)
  );

  // tags of the pair being read
  assign skip_dc = (rd_idx_q >= DcIdx);
  assign v0 = rd_idx_q + IdxW'(skip_dc);
  assign v1 = rd_idx_q + IdxW'(skip_dc) + 1'b1;

  iw_eq_pilot u_pilot0 (
      .v_i    (v0),
      .cycle_i(head.data_index[1:0]),
      .pilot_o(pilot0)
  );

  iw_eq_pilot u_pilot1 (
      .v_i    (v1),
      .cycle_i(head.data_index[1:0]),
      .pilot_o(pilot1)
  );

  always_ff @(posedge clk_i) begin
    if (read_go) begin
      flight0_q.last <= 1'b0;
      flight0_q.user <= '{
          gap: head.gap,
          pilot: pilot0,
          v: v0,
          data_index: head.data_index,
          frame: head.frame,
          carrier: head.carrier
      };
      flight1_q.last <= desc_pop;
      flight1_q.user <= '{
          gap: head.gap,
          pilot: pilot1,
          v: v1,
          data_index: head.data_index,
          frame: head.frame,
          carrier: head.carrier
      };
    end
  end

  // output register queue
  out_entry_t out_q[OutDepth];
  logic [OutPtrW-1:0] out_wr_q;
  logic [OutPtrW-1:0] out_rd_q;
  logic out_pop;
  out_entry_t out_head;

  assign out_head = out_q[out_rd_q];
  assign out_pop  = m_axis_tvalid_o && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wr_q <= '0;
      out_rd_q <= '0;
      out_count_q <= '0;
    end else begin
      if (flight_q) begin
        out_wr_q <= out_wr_q + OutPtrW'(2);
      end
      if (out_pop) begin
        out_rd_q <= out_rd_q + 1'b1;
      end
      out_count_q <= out_count_q + (flight_q ? (OutPtrW + 1)'(2) : '0) - (OutPtrW + 1)'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (flight_q) begin
      out_q[out_wr_q] <= '{
          last: flight0_q.last,
          user: flight0_q.user,
          data: rdata[AxisDataW-1:0]
      };
      out_q[out_wr_q+1'b1] <= '{
          last: flight1_q.last,
          user: flight1_q.user,
          data: rdata[WordW-1:AxisDataW]
      };
    end
  end

  assign m_axis_tvalid_o = (out_count_q != '0);
  assign m_axis_tdata_o  = out_head.data;
  assign m_axis_tuser_o  = out_head.user;
  assign m_axis_tlast_o  = out_head.last;

  always_comb begin
    delivered_o = '0;
    if (out_pop && out_head.last) begin
      delivered_o[out_head.user.carrier] = 1'b1;
    end
  end

  // checks
  `IW_ASSERT(axis_hold_a, (m_axis_tvalid_o && !m_axis_tready_i) |=> (m_axis_tvalid_o && $stable
                          (m_axis_tdata_o) && $stable(m_axis_tuser_o) && $stable(m_axis_tlast_o)))
  `IW_ASSERT(reserved_in_range_a, reserved_q <= FillW'(Depth))
  `IW_ASSERT(reserved_covers_words_a, 32'(reserved_q) >= 2 * 32'(words_q) + 32'(half_q))
  `IW_ASSERT(words_in_range_a, 32'(words_q) <= Words)
  `IW_ASSERT(no_read_when_empty_a, !read_go || (desc_count_q != '0))
  `IW_ASSERT(desc_no_overflow_a,
             !reserve_i || (desc_count_q < (DescPtrW + 1)'(DescDepth)) || desc_pop)
  `IW_ASSERT(out_no_overflow_a, out_count_q <= (OutPtrW + 1)'(OutDepth))
  `IW_ASSERT(reserve_with_space_a, !reserve_i || space_o)
  `IW_ASSERT_KNOWN(tvalid_known_a, m_axis_tvalid_o)
  `IW_PROVE(reserved_in_range_p, reserved_q <= FillW'(Depth))
  `IW_PROVE(out_no_overflow_p, out_count_q <= (OutPtrW + 1)'(OutDepth))
  `IW_ASSERT(reserved_per_symbol_a,
             32'(reserved_q) == NumActive * 32'(desc_count_q) - 32'(rd_idx_q))
  `IW_ASSERT(desc_three_a, desc_count_q <= (DescPtrW + 1)'(3))
  `IW_PROVE(reserved_per_symbol_p, 32'(reserved_q) == NumActive * 32'(desc_count_q) - 32'(rd_idx_q))
  `IW_PROVE(desc_three_p, desc_count_q <= (DescPtrW + 1)'(3))

endmodule
