module iw_eq
  import iw_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  re_t                      re_i,
    input  epoch_t [NumCarriers-1:0] epoch_i,
    input  logic   [NumCarriers-1:0] gap_set_i,
    output logic                     m_axis_tvalid_o,
    input  logic                     m_axis_tready_i,
    output logic   [  AxisDataW-1:0] m_axis_tdata_o,
    output logic   [  AxisUserW-1:0] m_axis_tuser_o,
    output logic                     m_axis_tlast_o,
    output logic   [NumCarriers-1:0] admit_o,
    output logic   [NumCarriers-1:0] drop_o,
    output logic   [NumCarriers-1:0] delivered_o
);

  `include "iw_assert.svh"

  localparam int unsigned BufferDepth = 2048;
  localparam int unsigned CountW = VW;
  localparam logic [CountW-1:0] LastCount = CountW'(NumActive - 1);

  carrier_t carrier;
  logic first;
  logic epoch_ok;
  logic space;
  logic admit;
  logic refuse;
  logic keep;
  logic job_keep_q;
  logic [NumCarriers-1:0] gap_q;
  logic desc_gap;

  logic eq_valid;
  axis_data_t eq_data;

  // admission at the first re of a job
  assign carrier = re_i.tag.carrier;
  assign first = re_i.valid && re_i.tag.first;
  assign epoch_ok = (re_i.tag.epoch == epoch_i[carrier]);
  assign admit = first && epoch_ok && space;
  assign refuse = first && epoch_ok && !space;
  assign keep = re_i.valid && (first ? admit : job_keep_q);
  assign desc_gap = gap_q[carrier] || gap_set_i[carrier] || re_i.stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_keep_q <= 1'b0;
    end else if (first) begin
      job_keep_q <= admit;
    end
  end

  // gap flags, taken by the next admitted symbol of the carrier
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else begin
      for (int c = 0; c < NumCarriers; c++) begin
        if (admit && (32'(carrier) == c)) begin
          gap_q[c] <= 1'b0;
        end else if (gap_set_i[c] || (refuse && (32'(carrier) == c))) begin
          gap_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    admit_o = '0;
    drop_o = '0;
    admit_o[carrier] = admit;
    drop_o[carrier] = refuse;
  end

  // equalizer
  iw_eq_mmse u_mmse (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (keep),
      .y_i        (re_i.y),
      .h_i        (re_i.h),
      .noise_var_i(re_i.noise_var),
      .valid_o    (eq_valid),
      .i_o        (eq_data.i),
      .q_o        (eq_data.q),
      .rel_o      (eq_data.reliability)
  );

  // buffer and stream
  iw_eq_buffer #(
      .Depth(BufferDepth)
  ) u_buffer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reserve_i        (admit),
      .desc_carrier_i   (carrier),
      .desc_frame_i     (re_i.tag.frame),
      .desc_data_index_i(re_i.tag.data_index),
      .desc_gap_i       (desc_gap),
      .space_o          (space),
      .valid_i          (eq_valid),
      .data_i           (eq_data),
      .m_axis_tvalid_o  (m_axis_tvalid_o),
      .m_axis_tready_i  (m_axis_tready_i),
      .m_axis_tdata_o   (m_axis_tdata_o),
      .m_axis_tuser_o   (m_axis_tuser_o),
      .m_axis_tlast_o   (m_axis_tlast_o),
      .delivered_o      (delivered_o)
  );

  // input stream checks
  logic job_active_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count;
  logic [VW-1:0] expected_v;
  logic expected_pilot;

  assign count = first ? '0 : count_q;
  assign expected_v = count + VW'(count >= CountW'(DcIndex));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q <= 1'b0;
      count_q <= '0;
    end else if (re_i.valid) begin
      job_active_q <= !re_i.tag.last;
      count_q <= count + 1'b1;
    end
  end

  iw_eq_pilot u_pilot_check (
      .v_i    (re_i.v),
      .cycle_i(re_i.tag.data_index[1:0]),
      .pilot_o(expected_pilot)
  );

  `IW_ASSERT(first_only_between_jobs_a, !first || !job_active_q)
  `IW_ASSERT(re_inside_job_a, !re_i.valid || first || job_active_q)
  `IW_ASSERT(last_on_768th_a, !re_i.valid || (re_i.tag.last == (count == LastCount)))
  `IW_ASSERT(v_in_order_a, !re_i.valid || (re_i.v == expected_v))
  `IW_ASSERT(pilot_flag_a, !re_i.valid || (re_i.pilot == expected_pilot))
  `IW_ASSERT(data_symbols_only_a, !re_i.valid || (re_i.tag.kind == SymD))
  `IW_ASSERT(one_decision_a, $onehot0({admit, refuse}))
  `IW_ASSERT_KNOWN(re_valid_known_a, re_i.valid)

endmodule
