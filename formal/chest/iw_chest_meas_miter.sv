module iw_chest_meas_miter
  import iw_pkg::*;
  import iw_chest_pkg::*;
#(
    parameter int unsigned Victim = 0,
    parameter int unsigned CpSpacing = 39,
    parameter int unsigned MinSymbol = NumBinsOut,
    parameter int unsigned RestartSpacing = 4608
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic        [NumCarriers-1:0] restart_i,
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

  // Events in the orders the write side produces. A start carries the current epoch of its
  // carrier and a symbol kind of the framer, and the done event repeats the tag of the open
  // symbol at least MinSymbol clocks later. Pilots and captures come only while a symbol is open
  // and its carrier has not restarted.
  localparam int unsigned AgeW = $clog2(MinSymbol + 1);
  localparam int unsigned GapW = $clog2(CpSpacing + 1);

  // Restarts of a carrier are at least RestartSpacing clocks apart, and its epoch steps by one in
  // the clock of each restart, as formal-csr-carrier proves for the carrier control.
  localparam int unsigned SpacingW = $clog2(RestartSpacing + 1);

  logic [NumCarriers-1:0] restart;
  logic [NumCarriers-1:0][SpacingW-1:0] restart_gap_q;
  epoch_t [NumCarriers-1:0] epoch_q;
  epoch_t [NumCarriers-1:0] epoch;

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      restart[c] = restart_i[c] && (restart_gap_q[c] == '0);
      epoch[c]   = epoch_q[c] + epoch_t'(restart[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_gap_q <= '0;
      epoch_q <= '0;
    end else begin
      epoch_q <= epoch;
      for (int c = 0; c < NumCarriers; c++) begin
        if (restart[c]) begin
          restart_gap_q[c] <= SpacingW'(RestartSpacing - 1);
        end else if (restart_gap_q[c] != '0) begin
          restart_gap_q[c] <= restart_gap_q[c] - 1'b1;
        end
      end
    end
  end

  logic open_q;
  sym_info_t open_info_q;
  logic signed [WinOffW-1:0] open_offset_b_q;
  logic [AgeW-1:0] open_age_q;
  logic [GapW-1:0] cp_gap_q;
  logic cp_last_q;

  sym_evt_t start_m, done_m;
  cp_evt_t cp_m;
  capture_t capture_m;
  rsearch_t rsearch_m;
  ref_sum_t ref_sum_m;
  logic open_live;

  assign open_live = open_q && (open_info_q.epoch == epoch[open_info_q.carrier]) &&
                     !restart[open_info_q.carrier];

  // The unit's own input rules are read from copy a. One done event, reference sum and search
  // result are pending at a time, no start comes while a done event is pending, and no capture
  // comes during a copy.
  always_comb begin
    start_m = start_i;
    start_m.info.epoch = epoch[start_i.info.carrier];
    start_m.valid = start_i.valid && (start_i.info.kind != sym_kind_e'(2'd3)) &&
                    !u_a.done_pending_q;

    done_m = '0;
    done_m.valid = done_i.valid && open_live && !start_m.valid && !u_a.done_pending_q &&
                   (open_age_q == AgeW'(MinSymbol));
    done_m.info = open_info_q;

    cp_m = cp_i;
    cp_m.valid = cp_i.valid && open_live && !start_m.valid && !done_m.valid && (cp_gap_q == '0);

    capture_m = capture_i;
    capture_m.valid = capture_i.valid && open_live && !start_m.valid && !done_m.valid &&
                      !cp_last_q && !u_a.copy_active_q;

    rsearch_m = rsearch_i;
    rsearch_m.valid = rsearch_i.valid && !u_a.rsearch_q.valid;

    ref_sum_m = ref_sum_i;
    ref_sum_m.valid = ref_sum_i.valid && !u_a.ref_pending_q.valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      open_info_q <= '0;
      open_offset_b_q <= '0;
      open_age_q <= '0;
      cp_gap_q <= '0;
      cp_last_q <= 1'b0;
    end else begin
      if (start_m.valid) begin
        open_q <= !restart[start_m.info.carrier];
        open_info_q <= start_m.info;
        open_offset_b_q <= (start_m.info.carrier == VictimCarrier) ? victim_win_offset_i :
            start_m.info.win_offset;
      end else if (done_m.valid || !open_live) begin
        open_q <= 1'b0;
      end
      if (start_m.valid) begin
        open_age_q <= AgeW'(1);
      end else if (open_age_q != AgeW'(MinSymbol)) begin
        open_age_q <= open_age_q + 1'b1;
      end
      if (cp_m.valid) begin
        cp_gap_q <= GapW'(CpSpacing - 1);
      end else if (cp_gap_q != '0) begin
        cp_gap_q <= cp_gap_q - 1'b1;
      end
      cp_last_q <= cp_m.valid;
    end
  end

  // copy b differs in the victim's pilot values, window offsets and reference sums
  sym_evt_t start_b, done_b;
  cp_evt_t  cp_b;
  ref_sum_t ref_sum_b;

  always_comb begin
    start_b = start_m;
    done_b = done_m;
    cp_b = cp_m;
    ref_sum_b = ref_sum_m;
    if (start_m.info.carrier == VictimCarrier) begin
      start_b.info.win_offset = victim_win_offset_i;
    end
    done_b.info.win_offset = open_offset_b_q;
    if (open_info_q.carrier == VictimCarrier) begin
      cp_b.data = victim_cp_data_i;
    end
    if (ref_sum_m.carrier == VictimCarrier) begin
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
      .restart_i  (restart),
      .epoch_i    (epoch),
      .start_i    (start_m),
      .done_i     (done_m),
      .cp_i       (cp_m),
      .capture_i  (capture_m),
      .rsearch_i  (rsearch_m),
      .ref_sum_i  (ref_sum_m),
      .done_o     (done_a),
      .rsearch_o  (rsearch_a),
      .meas_o     (meas_a),
      .noise_var_o(noise_a)
  );

  iw_chest_meas u_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .restart_i  (restart),
      .epoch_i    (epoch),
      .start_i    (start_b),
      .done_i     (done_b),
      .cp_i       (cp_b),
      .capture_i  (capture_m),
      .rsearch_i  (rsearch_m),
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

  // a measurement of another carrier leaves, from a reference sum and from a pair of symbols
  cover property (@(posedge clk_i) rst_ni && meas_other && meas_a.from_ref);
  cover property (@(posedge clk_i) rst_ni && meas_other && !meas_a.from_ref);

endmodule
