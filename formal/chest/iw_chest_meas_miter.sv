module iw_chest_meas_miter
  import iw_pkg::*;
  import iw_chest_pkg::*;
#(
    parameter int unsigned Victim = 0
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic        [NumCarriers-1:0] restart_i,
    input epoch_t      [NumCarriers-1:0] epoch_i,
    input sym_evt_t                      start_i,
    input sym_evt_t                      done_i,
    input cp_evt_t                       cp_i,
    input capture_t                      capture_i,
    input rsearch_t                      rsearch_i,
    input ref_sum_t                      ref_sum_i,
    input cplx_t                         victim_cp_data_i,
    input logic signed [    WinOffW-1:0] victim_win_offset_i,
    input logic signed [    CordicW-1:0] victim_sum_re_i,
    input logic signed [    CordicW-1:0] victim_sum_im_i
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

  // carrier of the symbol being written, from the last start event of a current epoch
  carrier_t current_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
    end else if (start_i.valid && (start_i.info.epoch == epoch_i[start_i.info.carrier])) begin
      current_q <= start_i.info.carrier;
    end
  end

  // copy b differs in the victim's pilot values, window offsets and reference sums
  sym_evt_t start_b, done_b;
  cp_evt_t  cp_b;
  ref_sum_t ref_sum_b;

  always_comb begin
    start_b = start_i;
    done_b = done_i;
    cp_b = cp_i;
    ref_sum_b = ref_sum_i;
    if (start_i.info.carrier == VictimCarrier) begin
      start_b.info.win_offset = victim_win_offset_i;
    end
    if (done_i.info.carrier == VictimCarrier) begin
      done_b.info.win_offset = victim_win_offset_i;
    end
    if (current_q == VictimCarrier) begin
      cp_b.data = victim_cp_data_i;
    end
    if (ref_sum_i.carrier == VictimCarrier) begin
      ref_sum_b.re = victim_sum_re_i;
      ref_sum_b.im = victim_sum_im_i;
    end
  end

  sym_done_t done_a, done_out_b;
  rsearch_t rsearch_a, rsearch_b;
  track_meas_t meas_a, meas_b;
  logic [NumCarriers-1:0][NoiseW-1:0] noise_a, noise_b;

  iw_chest_meas u_a (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .restart_i  (restart_i),
      .epoch_i    (epoch_i),
      .start_i    (start_i),
      .done_i     (done_i),
      .cp_i       (cp_i),
      .capture_i  (capture_i),
      .rsearch_i  (rsearch_i),
      .ref_sum_i  (ref_sum_i),
      .done_o     (done_a),
      .rsearch_o  (rsearch_a),
      .meas_o     (meas_a),
      .noise_var_o(noise_a)
  );

  iw_chest_meas u_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .restart_i  (restart_i),
      .epoch_i    (epoch_i),
      .start_i    (start_b),
      .done_i     (done_b),
      .cp_i       (cp_b),
      .capture_i  (capture_i),
      .rsearch_i  (rsearch_i),
      .ref_sum_i  (ref_sum_b),
      .done_o     (done_out_b),
      .rsearch_o  (rsearch_b),
      .meas_o     (meas_b),
      .noise_var_o(noise_b)
  );

  logic done_other, meas_other, noise_same;

  assign done_other = done_a.valid && (done_a.info.carrier != VictimCarrier);
  assign meas_other = meas_a.valid && (meas_a.carrier != VictimCarrier);

  always_comb begin
    noise_same = 1'b1;
    for (int c = 0; c < NumCarriers; c++) begin
      if (c != Victim && noise_a[c] != noise_b[c]) begin
        noise_same = 1'b0;
      end
    end
  end

  `IW_CHECK(
      meas_timing_same_a,
      (done_a.valid == done_out_b.valid) && (meas_a.valid == meas_b.valid) && (rsearch_a == rsearch_b))
  `IW_CHECK(meas_done_isolated_a, done_other |-> (done_a == done_out_b))
  `IW_CHECK(meas_isolated_a, meas_other |-> (meas_a == meas_b))
  `IW_CHECK(meas_noise_isolated_a, noise_same)

  `IW_PROVE(
      meas_timing_same_p,
      (done_a.valid == done_out_b.valid) && (meas_a.valid == meas_b.valid) && (rsearch_a == rsearch_b))
  `IW_PROVE(meas_done_isolated_p, !done_other || (done_a == done_out_b))
  `IW_PROVE(meas_isolated_p, !meas_other || (meas_a == meas_b))
  `IW_PROVE(meas_noise_isolated_p, noise_same)

  // a measurement of another carrier leaves
  cover property (@(posedge clk_i) rst_ni && meas_other);

endmodule
