module iw_sync_framer
  import iw_pkg::*;
  import iw_sync_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  corr_row_t                                   row_i,
    input  carrier_cfg_t [NumCarriers-1:0]              cfg_i,
    input  fe_plan_t     [NumCarriers-1:0]              plan_i,
    input  logic         [NumCarriers-1:0]              restart_i,
    input  epoch_t       [NumCarriers-1:0]              epoch_i,
    input  logic                                        theta_valid_i,
    input  carrier_t                                    theta_carrier_i,
    input  logic signed  [     ThetaW-1:0]              theta_i,
    input  rsearch_t                                    search_i,
    input  step_t        [NumCarriers-1:0]              step_i,
    input  loop_t        [NumCarriers-1:0]              freq_i,
    input  logic         [NumCarriers-1:0][WinOffW-1:0] win_frac_i,
    input  logic         [NumCarriers-1:0][       15:0] rate_i,
    input  logic         [NumCarriers-1:0]              uncorrected_i,
    output derot_row_t                                  derot_o,
    output logic                                        vec_req_o,
    output carrier_t                                    vec_carrier_o,
    output run_acc_t                                    vec_re_o,
    output run_acc_t                                    vec_im_o,
    output logic         [NumCarriers-1:0]              loop_clear_o,
    output logic         [NumCarriers-1:0]              loop_track_o,
    output period_evt_t                                 period_o,
    output logic                                        ref_start_o,
    output carrier_t                                    ref_carrier_o,
    output rsearch_t                                    rsearch_o,
    output bin_shift_t   [NumCarriers-1:0]              bin_shift_o,
    output sync_status_t [NumCarriers-1:0]              status_o,
    output logic         [NumCarriers-1:0]              frame_detected_o,
    output logic         [NumCarriers-1:0]              rsearch_fail_o,
    output logic         [NumCarriers-1:0]              lock_loss_o,
    output logic         [NumCarriers-1:0]              slip_o,
    output logic         [NumCarriers-1:0]              restart_req_o
);

  `include "iw_assert.svh"

  typedef logic signed [PosW-1:0] pos_t;

  // per-carrier state
  sync_state_e state_q[NumCarriers];
  logic blocked_q[NumCarriers];
  sym_kind_e kind_q[NumCarriers];
  pos_t pos_q[NumCarriers];
  logic [DataIdxW-1:0] index_q[NumCarriers];
  logic [FrameW-1:0] frame_q[NumCarriers];
  logic open_q[NumCarriers];
  logic [WinOffW-1:0] win_off_q[NumCarriers];
  logic [FreqWordW-1:0] word_q[NumCarriers];
  logic [FreqWordW-1:0] word_next_q[NumCarriers];
  // phase kept negated, as the derotator takes it
  logic [FreqWordW-1:0] angle_q[NumCarriers];
  logic signed [ThetaW-1:0] theta_q[NumCarriers];
  bin_shift_t shift_q[NumCarriers];
  // packed, so the assertions can take its past value
  logic [NumCarriers-1:0][3:0] fails_q;
  logic ref_wait_q[NumCarriers];
  logic check_q[NumCarriers];
  logic [NumCarriers-1:0] uncorrected_q;

  // row of one carrier
  carrier_t rc;
  logic row_live;
  logic row_current[NumCarriers];
  logic row_framing;
  logic row_end;
  step_t row_step;
  sym_kind_e kind_d;
  pos_t pos_d;
  logic [DataIdxW-1:0] index_d;
  logic [FrameW-1:0] frame_d;
  logic [WinOffW-1:0] win_off_d;
  logic [FreqWordW-1:0] word_d, angle_d;
  logic first_d, last_d, emit_d, open_d;
  logic new_frame;
  logic check_pass, check_fail, ref_timeout;
  logic detect_take;

  assign rc = row_i.carrier;
  assign row_live = row_i.valid && row_current[rc] && !restart_i[rc];
  assign row_framing = row_live && ((state_q[rc] == SyncAcquire) || (state_q[rc] == SyncTrack));
  assign detect_take = row_live && (state_q[rc] == SyncSearch) && !blocked_q[rc] && row_i.detect;
  assign row_end = pos_q[rc] == pos_t'(PeriodEnd);
  assign row_step = row_end ? step_i[rc] : '0;

  // per-carrier adders, so the row's carrier selects their results
  logic [FreqWordW-1:0] angle_hold[NumCarriers], angle_load[NumCarriers];
  logic [WinOffW-1:0] frac_neg[NumCarriers];
  logic limit_now[NumCarriers];
  logic last_data[NumCarriers];

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      row_current[c] = row_i.epoch == epoch_i[c];
      last_data[c] = index_q[c] + 1'b1 >= cfg_i[c].n_data;
      angle_hold[c] = angle_q[c] - word_q[c];
      angle_load[c] = angle_q[c] - word_next_q[c];
      frac_neg[c] = -win_frac_i[c];
      limit_now[c] = limit_hit(fails_q[c], cfg_i[c].fail_limit);
    end
  end

  always_comb begin
    kind_d = kind_q[rc];
    index_d = index_q[rc];
    frame_d = frame_q[rc];
    word_d = word_q[rc];
    pos_d = pos_q[rc] + 1'b1;
    new_frame = 1'b0;
    if (row_end) begin
      unique case (kind_q[rc])
        SymS: begin
          kind_d  = SymR;
          index_d = '0;
        end
        SymR: begin
          kind_d  = SymD;
          index_d = '0;
        end
        default: begin
          if (last_data[rc]) begin
            kind_d = SymS;
            index_d = '0;
            frame_d = frame_q[rc] + 1'b1;
            new_frame = 1'b1;
          end else begin
            index_d = index_q[rc] + 1'b1;
          end
        end
      endcase

      // a slip stretches or shortens the period before the window
      pos_d  = -pos_t'(row_step);
      word_d = word_next_q[rc];
    end
    angle_d = row_end ? angle_load[rc] : angle_hold[rc];
    first_d = pos_d == pos_t'(WinStart);
    last_d = pos_d == pos_t'(WinEnd);
    emit_d = first_d || (open_q[rc] && (pos_d > pos_t'(WinStart)) && (pos_d <= pos_t'(WinEnd)));
    open_d = first_d ? 1'b1 : (last_d ? 1'b0 : open_q[rc] && !row_end);
    // the loop's tau falls by one when a slip moves the window later, so the offset is its negative
    win_off_d = first_d ? frac_neg[rc] : win_off_q[rc];
  end

  function automatic logic [FreqWordW-1:0] theta_word(logic signed [ThetaW-1:0] theta);
    return FreqWordW'($signed(theta)) << 7;
  endfunction

  // s check against the expected plateau center, both positions computed ahead of the period end
  pos_t pos_run;
  logic signed [PosW:0] dist_run, dist_end;
  logic near_run, near_end, check_near, kind_s;

  assign pos_run = pos_q[rc] + 1'b1;
  assign dist_run = (PosW + 1)'(pos_run) - (PosW + 1)'(CheckCenter) - (PosW + 1)'(row_i.age);
  assign dist_end = (PosW + 1)'(-pos_t'(step_i[rc])) - (PosW + 1)'(CheckCenter) -
      (PosW + 1)'(row_i.age);
  assign near_run = (dist_run <= $signed(
      (PosW + 1)'(CheckTol)
  )) && (dist_run >= -$signed(
      (PosW + 1)'(CheckTol)
  ));
  assign near_end = (dist_end <= $signed(
      (PosW + 1)'(CheckTol)
  )) && (dist_end >= -$signed(
      (PosW + 1)'(CheckTol)
  ));
  assign check_near = row_end ? near_end : near_run;
  assign kind_s = row_end ? new_frame : (kind_q[rc] == SymS);
  assign check_pass = row_framing && (state_q[rc] == SyncTrack) && check_q[rc] && kind_s &&
      row_i.detect && check_near;
  // the window's last sample never follows a period end, so S and the position come from the state
  assign check_fail = row_framing && (state_q[rc] == SyncTrack) && check_q[rc] &&
      (kind_q[rc] == SymS) && (pos_q[rc] == pos_t'(WinEnd - 1)) && !check_pass;
  assign ref_timeout = row_framing && new_frame && ref_wait_q[rc];

  // integer offset results wait one clock when they meet a row of their carrier
  rsearch_t result_q;
  logic result_take;
  logic result_live;
  carrier_t sc;
  logic result_pass;

  assign sc = result_q.carrier;
  assign result_take = result_q.valid && !(row_live && (rc == sc));
  assign result_live = result_take && (result_q.epoch == epoch_i[sc]) && !restart_i[sc] &&
      ref_wait_q[sc] && ((state_q[sc] == SyncAcquire) || (state_q[sc] == SyncTrack));
  assign result_pass = (state_q[sc] == SyncAcquire) ? result_q.pass :
      (result_q.pass && (result_q.shift == '0));

  function automatic logic limit_hit(logic [3:0] fails, logic [3:0] limit);
    return (fails + 1'b1) >= ((limit == '0) ? 4'd1 : limit);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (search_i.valid) begin
      result_q <= search_i;
    end else if (result_take) begin
      result_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCarriers; c++) begin
        state_q[c] <= SyncOff;
        blocked_q[c] <= 1'b0;
        kind_q[c] <= SymS;
        pos_q[c] <= '0;
        index_q[c] <= '0;
        frame_q[c] <= '0;
        open_q[c] <= 1'b0;
        win_off_q[c] <= '0;
        word_q[c] <= '0;
        word_next_q[c] <= '0;
        angle_q[c] <= '0;
        theta_q[c] <= '0;
        shift_q[c] <= '0;
        fails_q[c] <= '0;
        ref_wait_q[c] <= 1'b0;
        check_q[c] <= 1'b0;
      end
      frame_detected_o <= '0;
      rsearch_fail_o <= '0;
      lock_loss_o <= '0;
      slip_o <= '0;
      restart_req_o <= '0;
      rsearch_o <= '0;
      period_o <= '0;
      ref_start_o <= 1'b0;
      ref_carrier_o <= '0;
      vec_req_o <= 1'b0;
      vec_carrier_o <= '0;
      vec_re_o <= '0;
      vec_im_o <= '0;
      derot_o <= '0;
    end else begin
      derot_o.tag.carrier <= rc;
      derot_o.tag.epoch <= epoch_i[rc];
      derot_o.tag.kind <= kind_d;
      derot_o.tag.frame <= frame_d;
      derot_o.tag.data_index <= (kind_d == SymD) ? index_d : '0;
      derot_o.tag.win_offset <= win_off_d;
      derot_o.tag.bin_shift <= '0;
      derot_o.tag.uncorrected <= uncorrected_q[rc];
      derot_o.tag.first <= first_d;
      derot_o.tag.last <= last_d;
      derot_o.angle <= AngleW'(angle_d >> (FreqWordW - AngleW));
      derot_o.data <= row_i.data;
      period_o.carrier <= rc;
      period_o.step <= row_step;
      ref_carrier_o <= rc;
      vec_carrier_o <= rc;
      vec_re_o <= row_i.acc_re;
      vec_im_o <= row_i.acc_im;
      rsearch_o.carrier <= sc;
      rsearch_o.epoch <= result_q.epoch;
      rsearch_o.frame <= result_q.frame;
      frame_detected_o <= '0;
      rsearch_fail_o <= '0;
      lock_loss_o <= '0;
      slip_o <= '0;
      restart_req_o <= '0;
      rsearch_o.valid <= 1'b0;
      period_o.valid <= 1'b0;
      ref_start_o <= 1'b0;
      vec_req_o <= 1'b0;
      derot_o.valid <= 1'b0;

      // detection in search
      if (detect_take) begin
        state_q[rc] <= SyncAcquire;
        kind_q[rc] <= SymS;
        pos_q[rc] <= pos_t'(row_i.age) + pos_t'(DetectPos);
        index_q[rc] <= '0;
        frame_q[rc] <= '0;
        open_q[rc] <= 1'b0;
        word_q[rc] <= '0;
        angle_q[rc] <= '0;
        fails_q[rc] <= '0;
        ref_wait_q[rc] <= 1'b0;
        check_q[rc] <= 1'b0;
        frame_detected_o[rc] <= 1'b1;
        vec_req_o <= 1'b1;
      end

      // framing
      if (row_framing) begin
        kind_q[rc] <= kind_d;
        pos_q[rc] <= pos_d;
        index_q[rc] <= index_d;
        frame_q[rc] <= frame_d;
        open_q[rc] <= open_d;
        win_off_q[rc] <= win_off_d;
        word_q[rc] <= word_d;
        angle_q[rc] <= angle_d;
        derot_o.valid <= emit_d;
        period_o.valid <= row_end;
        slip_o[rc] <= row_step != '0;
        ref_start_o <= first_d && (kind_d == SymR);
        if (row_end && (kind_d == SymR)) begin
          ref_wait_q[rc] <= 1'b1;
        end
        if (new_frame && (state_q[rc] == SyncTrack)) begin
          check_q[rc] <= 1'b1;
        end
        // An S pass leaves the failure count, because the S check sees timing alone and a
        // carrier whose frequency has run off still passes it. Only an R pass clears the count.
        if (check_pass) begin
          check_q[rc] <= 1'b0;
          frame_detected_o[rc] <= 1'b1;
        end

        // failed checks and missing results
        if (ref_timeout) begin
          ref_wait_q[rc] <= 1'b0;
          rsearch_fail_o[rc] <= 1'b1;
        end
        if (ref_timeout && (state_q[rc] == SyncAcquire)) begin
          state_q[rc] <= SyncSearch;
          blocked_q[rc] <= 1'b1;
          restart_req_o[rc] <= 1'b1;
        end else if (check_fail || (ref_timeout && (state_q[rc] == SyncTrack))) begin
          check_q[rc] <= 1'b0;
          fails_q[rc] <= fails_q[rc] + 1'b1;
          if (limit_now[rc]) begin
            state_q[rc] <= SyncSearch;
            blocked_q[rc] <= 1'b1;
            lock_loss_o[rc] <= 1'b1;
            restart_req_o[rc] <= 1'b1;
          end
        end
      end

      // integer offset results
      if (result_live) begin
        ref_wait_q[sc]  <= 1'b0;
        rsearch_o.valid <= 1'b1;
        rsearch_o.pass  <= result_pass;
        rsearch_o.shift <= (state_q[sc] == SyncAcquire) && result_pass ? result_q.shift : '0;
        if (result_pass) begin
          fails_q[sc] <= '0;
          if (state_q[sc] == SyncAcquire) begin
            state_q[sc] <= SyncTrack;
            shift_q[sc] <= shift_q[sc] + result_q.shift;
          end
        end else begin
          rsearch_fail_o[sc] <= 1'b1;
          if (state_q[sc] == SyncAcquire) begin
            state_q[sc] <= SyncSearch;
            blocked_q[sc] <= 1'b1;
            restart_req_o[sc] <= 1'b1;
          end else begin
            fails_q[sc] <= fails_q[sc] + 1'b1;
            if (limit_now[sc]) begin
              state_q[sc] <= SyncSearch;
              blocked_q[sc] <= 1'b1;
              lock_loss_o[sc] <= 1'b1;
              restart_req_o[sc] <= 1'b1;
            end
          end
        end
      end

      // next period's word, a clock ahead of its use
      for (int c = 0; c < NumCarriers; c++) begin
        word_next_q[c] <= theta_word(theta_q[c]) + freq_i[c];
      end

      // fractional offset
      if (theta_valid_i && (state_q[theta_carrier_i] == SyncAcquire)) begin
        theta_q[theta_carrier_i] <= theta_i;
      end

      // the stage plan settles a few clocks after the restart that asked for it
      for (int c = 0; c < NumCarriers; c++) begin
        if ((state_q[c] == SyncOff) && cfg_i[c].enable && plan_i[c].ok) begin
          state_q[c] <= SyncSearch;
        end
      end

      // restart wins over everything else of its carrier
      for (int c = 0; c < NumCarriers; c++) begin
        if (restart_i[c]) begin
          state_q[c] <= (cfg_i[c].enable && plan_i[c].ok) ? SyncSearch : SyncOff;
          blocked_q[c] <= 1'b0;
          kind_q[c] <= SymS;
          pos_q[c] <= '0;
          open_q[c] <= 1'b0;
          theta_q[c] <= '0;
          shift_q[c] <= '0;
          fails_q[c] <= '0;
          ref_wait_q[c] <= 1'b0;
          check_q[c] <= 1'b0;
          frame_detected_o[c] <= 1'b0;
          rsearch_fail_o[c] <= 1'b0;
          lock_loss_o[c] <= 1'b0;
          slip_o[c] <= 1'b0;
          restart_req_o[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      loop_clear_o[c] = restart_i[c] || (detect_take && (rc == carrier_t'(c)));
      loop_track_o[c] = state_q[c] == SyncTrack;
      bin_shift_o[c] = shift_q[c];
      status_o[c].state = state_q[c];
      status_o[c].frac_offset = theta_q[c];
      status_o[c].int_offset = shift_q[c];
      status_o[c].freq_loop = freq_i[c];
      status_o[c].time_loop = rate_i[c];
    end
  end

  // frame counter wrapped since the detection, so an s window of frame 0 is legal again
  logic [NumCarriers-1:0] wrapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrapped_q <= '0;
    end else begin
      if (row_framing && new_frame && (frame_q[rc] == '1)) begin
        wrapped_q[rc] <= 1'b1;
      end
      if (detect_take) begin
        wrapped_q[rc] <= 1'b0;
      end
      for (int c = 0; c < NumCarriers; c++) begin
        if (restart_i[c]) begin
          wrapped_q[c] <= 1'b0;
        end
      end
    end
  end

  // windows of a period that started before the first r's correction was entered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncorrected_q <= '0;
    end else begin
      if (row_framing && row_end) begin
        uncorrected_q[rc] <= uncorrected_i[rc];
      end
      if (detect_take) begin
        uncorrected_q[rc] <= 1'b0;
      end
      for (int c = 0; c < NumCarriers; c++) begin
        if (restart_i[c]) begin
          uncorrected_q[c] <= 1'b0;
        end
      end
    end
  end

  logic s_frame_ok;
  assign s_frame_ok = (derot_o.tag.frame != '0) || wrapped_q[derot_o.tag.carrier];

  // The period that a detection places ends without a step, so the window of R lies where the
  // correlator put it. The correlator reads the stream ahead of the framer, and a slip moves only
  // the framer's count, never the samples that the detection is found on.
  logic [NumCarriers-1:0] placed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_q <= '0;
    end else begin
      if (row_framing && row_end) begin
        placed_q[rc] <= 1'b0;
      end
      if (detect_take) begin
        placed_q[rc] <= 1'b1;
      end
      for (int c = 0; c < NumCarriers; c++) begin
        if (restart_i[c]) begin
          placed_q[c] <= 1'b0;
        end
      end
    end
  end

  `IW_ASSERT(placed_period_no_step_a, (row_framing && row_end && placed_q[rc]) |-> (row_step == '0))
  `IW_PROVE(placed_period_no_step_p, !(row_framing && row_end && placed_q[rc]) || (row_step == '0))
  `IW_ASSERT(first_has_window_a,
             !(derot_o.valid && derot_o.tag.first) || (derot_o.tag.kind != SymS) || s_frame_ok)
  `IW_ASSERT(result_not_lost_a, !(search_i.valid && result_q.valid && !result_take))
  `IW_ASSERT_KNOWN(state_known_a, state_q[rc])

  // a passed s check never lowers the failure count
  function automatic logic count_kept(logic [NumCarriers-1:0][3:0] now,
                                      logic [NumCarriers-1:0][3:0] earlier, carrier_t carrier);
    return now[carrier] >= earlier[carrier];
  endfunction

  `IW_ASSERT(s_pass_keeps_count_a, check_pass |=> count_kept(fails_q, $past(fails_q), $past(rc)))
  `IW_PROVE(s_pass_keeps_count_p, !$past(check_pass) || count_kept(
            fails_q, $past(fails_q), $past(rc)))

endmodule
