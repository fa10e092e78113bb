module iw_sync_corr_miter
  import iw_pkg::*;
  import iw_sync_pkg::*;
#(
    parameter int unsigned Victim = 0
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           valid_i,
    input cplx_t                          data_i,
    input logic   [NumCarriers-1:0]       restart_i,
    input epoch_t [NumCarriers-1:0]       epoch_i,
    input logic   [NumCarriers-1:0][15:0] threshold_i,
    input logic                           victim_valid_i,
    input cplx_t                          victim_data_i,
    input logic                           victim_restart_i,
    input epoch_t                         victim_epoch_i,
    input logic   [           15:0]       victim_threshold_i
);

  `include "iw_assert.svh"
  `include "iw_formal.svh"

  localparam carrier_t VictimCarrier = carrier_t'(Victim);

  // every register of the correlator resets to zero, so the proof starts both copies from
  // zero and holds reset high, which keeps a reset out of the induction trace
  assume property (@(posedge clk_i) rst_ni);

  // multiplexed stream, carrier c in slot c
  carrier_t slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + carrier_t'(1);
    end
  end

  // copy b differs from copy a in the victim carrier only
  mux_sample_t sample_a, sample_b;
  logic [NumCarriers-1:0] restart_b;
  epoch_t [NumCarriers-1:0] epoch_b;
  logic [NumCarriers-1:0][15:0] threshold_b;

  always_comb begin
    sample_a = '{valid: valid_i, carrier: slot_q, data: data_i};
    sample_b = sample_a;
    if (slot_q == VictimCarrier) begin
      sample_b.valid = victim_valid_i;
      sample_b.data  = victim_data_i;
    end
    restart_b = restart_i;
    epoch_b = epoch_i;
    threshold_b = threshold_i;
    restart_b[Victim] = victim_restart_i;
    epoch_b[Victim] = victim_epoch_i;
    threshold_b[Victim] = victim_threshold_i;
  end

  corr_row_t row_a, row_b;

  iw_sync_corr u_a (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .sample_i   (sample_a),
      .restart_i  (restart_i),
      .epoch_i    (epoch_i),
      .threshold_i(threshold_i),
      .row_o      (row_a)
  );

  iw_sync_corr u_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .sample_i   (sample_b),
      .restart_i  (restart_b),
      .epoch_i    (epoch_b),
      .threshold_i(threshold_b),
      .row_o      (row_b)
  );


  // helper invariants for the induction: every state of another carrier agrees
  function automatic logic same_tail(logic other, logic equal);
    return !other || equal;
  endfunction

  for (genvar c = 0; c < NumCarriers; c++) begin : g_context
    if (c != Victim) begin : g_other
      `IW_PROVE(count_same_p,
                (u_a.count_q[c] == u_b.count_q[c]) && (u_a.wptr_q[c] == u_b.wptr_q[c]))
      `IW_PROVE(sums_same_p,
                (u_a.sum_re_q[c] == u_b.sum_re_q[c]) && (u_a.sum_im_q[c] == u_b.sum_im_q[c])
                && (u_a.energy_q[c] == u_b.energy_q[c]))
      `IW_PROVE(run_same_p,
                (u_a.run_open_q[c] == u_b.run_open_q[c]) && (u_a.run_len_q[c] == u_b.run_len_q[c])
                && (u_a.run_last_q[c] == u_b.run_last_q[c]) && (u_a.quiet_q[c] == u_b.quiet_q[c])
                && (u_a.run_shift_q[c] == u_b.run_shift_q[c]))
      `IW_PROVE(peak_same_p,
                (u_a.smooth_q[c] == u_b.smooth_q[c]) && (u_a.peak_value_q[c] == u_b.peak_value_q[c])
                && (u_a.peak_pos_q[c] == u_b.peak_pos_q[c])
                && (u_a.frac_re_q[c] == u_b.frac_re_q[c]) && (u_a.frac_im_q[c] == u_b.frac_im_q[c])
                && (u_a.peak_frac_re_q[c] == u_b.peak_frac_re_q[c])
                && (u_a.peak_frac_im_q[c] == u_b.peak_frac_im_q[c]))
      `IW_PROVE(ram_read_same_p, u_a.ram_rdata[c] == u_b.ram_rdata[c])
      for (genvar w = 0; w < FftN; w++) begin : g_word
        `IW_PROVE(ram_same_p, u_a.g_delay[c].u_delay.mem_q[w] == u_b.g_delay[c].u_delay.mem_q[w])
      end
    end
  end

  // tags are reset and data registers are not, so data must agree only behind a valid tag
  logic s4_live;

  assign s4_live = (u_a.s4_carrier_q != VictimCarrier) && u_a.s4_valid_q;

  `IW_PROVE(s1_same_p, (u_a.s1_q.carrier == u_b.s1_q.carrier) && same_tail(
            u_a.s1_q.carrier != VictimCarrier, u_a.s1_q == u_b.s1_q))
  `IW_PROVE(s2_same_p, (u_a.s2_q.carrier == u_b.s2_q.carrier) && same_tail(
            u_a.s2_q.carrier != VictimCarrier, u_a.s2_q == u_b.s2_q))
  `IW_PROVE(s3_same_p, (u_a.s3_q.carrier == u_b.s3_q.carrier) && same_tail(
            u_a.s3_q.carrier != VictimCarrier, u_a.s3_q == u_b.s3_q) && same_tail(
            u_a.s3_q.carrier != VictimCarrier, u_a.s3_old_q == u_b.s3_old_q))
  `IW_PROVE(
      s4_same_p, (u_a.s4_carrier_q == u_b.s4_carrier_q) && same_tail(
      u_a.s4_carrier_q != VictimCarrier,
      (u_a.s4_valid_q == u_b.s4_valid_q) && (u_a.s4_old_q == u_b.s4_old_q) && (u_a.s4_epoch_q == u_b.s4_epoch_q) && (u_a.s4_count_q == u_b.s4_count_q)
      ) && same_tail(s4_live, (u_a.s4_mid_q == u_b.s4_mid_q) && (u_a.s4_new_q == u_b.s4_new_q)))
  `IW_PROVE(
      s5_same_p, (u_a.s5_q.carrier == u_b.s5_q.carrier) && same_tail(
      u_a.s5_q.carrier != VictimCarrier, u_a.s5_q == u_b.s5_q) && same_tail(
      (u_a.s5_q.carrier != VictimCarrier) && u_a.s5_q.valid,
      (u_a.s5_in_re_q == u_b.s5_in_re_q) && (u_a.s5_in_im_q == u_b.s5_in_im_q) && (u_a.s5_out_re_q == u_b.s5_out_re_q) && (u_a.s5_out_im_q == u_b.s5_out_im_q) && (u_a.s5_in_pow_q == u_b.s5_in_pow_q) && (u_a.s5_out_pow_q == u_b.s5_out_pow_q)
      ))
  `IW_PROVE(
      s6_same_p, (u_a.s6_q.carrier == u_b.s6_q.carrier) && same_tail(
      u_a.s6_q.carrier != VictimCarrier, u_a.s6_q == u_b.s6_q) && same_tail(
      (u_a.s6_q.carrier != VictimCarrier) && u_a.s6_q.valid,
      (u_a.s6_dp_re_q == u_b.s6_dp_re_q) && (u_a.s6_dp_im_q == u_b.s6_dp_im_q) && (u_a.s6_de_q == u_b.s6_de_q) && (u_a.s6_sum_re_q == u_b.s6_sum_re_q) && (u_a.s6_sum_im_q == u_b.s6_sum_im_q) && (u_a.s6_energy_q == u_b.s6_energy_q)
      ))
  `IW_PROVE(
      s7_same_p, (u_a.s7_q.carrier == u_b.s7_q.carrier) && same_tail(
      u_a.s7_q.carrier != VictimCarrier, u_a.s7_q == u_b.s7_q) && same_tail(
      (u_a.s7_q.carrier != VictimCarrier) && u_a.s7_q.valid,
      (u_a.s7_p_re_q == u_b.s7_p_re_q) && (u_a.s7_p_im_q == u_b.s7_p_im_q) && (u_a.s7_e_q == u_b.s7_e_q)
      ))
  `IW_PROVE(
      s8_same_p, (u_a.s8_q.carrier == u_b.s8_q.carrier) && same_tail(
      u_a.s8_q.carrier != VictimCarrier, u_a.s8_q == u_b.s8_q) && same_tail(
      (u_a.s8_q.carrier != VictimCarrier) && u_a.s8_q.valid,
      (u_a.s8_p_re_q == u_b.s8_p_re_q) && (u_a.s8_p_im_q == u_b.s8_p_im_q) && (u_a.s8_e_q == u_b.s8_e_q) && (u_a.s8_enough_q == u_b.s8_enough_q) && (u_a.s8_shift_q == u_b.s8_shift_q)
      ))
  `IW_PROVE(
      s9_same_p, (u_a.s9_q.carrier == u_b.s9_q.carrier) && same_tail(
      u_a.s9_q.carrier != VictimCarrier, u_a.s9_q == u_b.s9_q) && same_tail(
      (u_a.s9_q.carrier != VictimCarrier) && u_a.s9_q.valid,
      (u_a.s9_p_re_q == u_b.s9_p_re_q) && (u_a.s9_p_im_q == u_b.s9_p_im_q) && (u_a.s9_e_q == u_b.s9_e_q) && (u_a.s9_enough_q == u_b.s9_enough_q) && (u_a.s9_threshold_q == u_b.s9_threshold_q)
      ))
  `IW_PROVE(
      s10_same_p, (u_a.s10_q.carrier == u_b.s10_q.carrier) && same_tail(
      u_a.s10_q.carrier != VictimCarrier, u_a.s10_q == u_b.s10_q) && same_tail(
      (u_a.s10_q.carrier != VictimCarrier) && u_a.s10_q.valid,
      (u_a.s10_p_re_q == u_b.s10_p_re_q) && (u_a.s10_p_im_q == u_b.s10_p_im_q) && (u_a.s10_sq_re_q == u_b.s10_sq_re_q) && (u_a.s10_sq_im_q == u_b.s10_sq_im_q) && (u_a.s10_scaled_q == u_b.s10_scaled_q) && (u_a.s10_enough_q == u_b.s10_enough_q)
      ))
  `IW_PROVE(
      s11_same_p, (u_a.s11_q.carrier == u_b.s11_q.carrier) && same_tail(
      u_a.s11_q.carrier != VictimCarrier, u_a.s11_q == u_b.s11_q) && same_tail(
      (u_a.s11_q.carrier != VictimCarrier) && u_a.s11_q.valid,
      (u_a.s11_p_re_q == u_b.s11_p_re_q) && (u_a.s11_p_im_q == u_b.s11_p_im_q) && (u_a.s11_lhs_q == u_b.s11_lhs_q) && (u_a.s11_rhs_q == u_b.s11_rhs_q) && (u_a.s11_enough_q == u_b.s11_enough_q) && (u_a.s11_open_q == u_b.s11_open_q) && (u_a.s11_quiet_q == u_b.s11_quiet_q) && (u_a.s11_len_q == u_b.s11_len_q) && (u_a.s11_frac_re_q == u_b.s11_frac_re_q) && (u_a.s11_frac_im_q == u_b.s11_frac_im_q) && (u_a.s11_peak_frac_re_q == u_b.s11_peak_frac_re_q) && (u_a.s11_peak_frac_im_q == u_b.s11_peak_frac_im_q) && (u_a.s11_smooth_q == u_b.s11_smooth_q)
      ))

  logic other;
  assign other = row_a.carrier != VictimCarrier;

  `IW_CHECK(corr_same_carrier_a, row_a.carrier == row_b.carrier)
  `IW_CHECK(corr_isolated_a, other |-> (row_a == row_b))
  `IW_PROVE(corr_same_carrier_p, row_a.carrier == row_b.carrier)
  `IW_PROVE(corr_isolated_p, !other || (row_a == row_b))

  // reached only when the old sample of a full window is used
  cover property (@(posedge clk_i) rst_ni && other && row_a.valid && row_a.detect);

endmodule
