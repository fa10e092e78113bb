module iw_cover_points
  import iw_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           port_rst_ni,
    input logic                           psel_i,
    input logic                           pslverr_o,
    input logic                           pready_o,
    input logic                           m_axis_tvalid_o,
    input logic                           m_axis_tready_i,
    input logic                           m_axis_tlast_o,
    input carrier_t                       carrier_i,
    input logic                           irq_o,
    input logic         [NumCarriers-1:0] restart,
    input logic         [NumCarriers-1:0] gap_set,
    input carrier_evt_t [NumCarriers-1:0] events,
    input logic         [QueueLevelW-1:0] job_queue_max
);

  `include "iw_assert.svh"

  localparam int unsigned AlignedQueueLevel = 4;

  logic [NumCarriers-1:0] open_d, open_q;

  // carriers with a symbol part way out
  always_comb begin
    open_d = open_q;
    if (m_axis_tvalid_o && m_axis_tready_i) begin
      open_d[carrier_i] = !m_axis_tlast_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_d;
    end
  end

  // apb access held off by the internal reset
  cover_apb_in_reset :
  cover property (@(posedge clk_i) port_rst_ni && !rst_ni && psel_i && !pready_o);

  // stream
  `IW_COVER(cover_axis_stall, m_axis_tvalid_o && !m_axis_tready_i)
  `IW_COVER(cover_axis_symbol_end, m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o)
  `IW_COVER(cover_apb_error, psel_i && pready_o && pslverr_o)
  `IW_COVER(cover_irq, irq_o)
  `IW_COVER(cover_job_backlog, job_queue_max >= QueueLevelW'(AlignedQueueLevel))

  // carrier events
  for (genvar c = 0; c < NumCarriers; c++) begin : g_carrier
    `IW_COVER(cover_frame_detected, events[c].frame_detected)
    `IW_COVER(cover_data_start, events[c].data_start)
    `IW_COVER(cover_delivered, events[c].delivered)
    `IW_COVER(cover_host_restart, restart[c])
    `IW_COVER(cover_restart_mid_symbol, restart[c] && open_q[c])
    `IW_COVER(cover_gap_set, gap_set[c])
  end

  for (genvar c = 0; c < NumCarriers; c++) begin : g_fault
    `IW_COVER(cover_rsearch_fail, events[c].rsearch_fail)
    `IW_COVER(cover_lock_loss, events[c].lock_loss)
    `IW_COVER(cover_slip, events[c].slip)
    `IW_COVER(cover_restart_req, events[c].restart_req)
    `IW_COVER(cover_out_drop, events[c].out_drop)
  end

endmodule

// carrier is the low field of axis_user_t
bind iw_ofdm_rx iw_cover_points u_cover_points (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .port_rst_ni    (rst_ni),
    .psel_i         (psel_i),
    .pslverr_o      (pslverr_o),
    .pready_o       (pready_o),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tready_i(m_axis_tready_i),
    .m_axis_tlast_o (m_axis_tlast_o),
    .carrier_i      (m_axis_tuser_o[$bits(carrier_t)-1:0]),
    .irq_o          (irq_o),
    .restart        (restart),
    .gap_set        (gap_set),
    .events         (events),
    .job_queue_max  (job_queue_max)
);
