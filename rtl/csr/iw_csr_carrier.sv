module iw_csr_carrier
  import iw_pkg::*;
#(
    parameter int unsigned OffsetW = 8,
    parameter int unsigned NumCauses = 6,
    parameter int unsigned NumCounters = 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic         [  OffsetW-1:0] offset_i,
    input  logic                         write_i,
    input  logic         [ ApbDataW-1:0] wdata_i,
    input  logic         [ ApbDataW-1:0] wmask_i,
    output logic                         mapped_o,
    output logic                         read_only_o,
    output logic         [ ApbDataW-1:0] rdata_o,
    output carrier_cfg_t                 cfg_o,
    output logic                         restart_o,
    output epoch_t                       epoch_o,
    input  fe_plan_t                     plan_i,
    input  sync_status_t                 sync_status_i,
    input  logic         [   NoiseW-1:0] noise_var_i,
    input  carrier_evt_t                 events_i,
    output logic                         gap_set_o,
    output logic         [NumCauses-1:0] cause_o
);

  `include "iw_assert.svh"

  // register offsets
  localparam logic [OffsetW-1:0] OffCtrl = 8'h00;
  localparam logic [OffsetW-1:0] OffCenterFreq = 8'h04;
  localparam logic [OffsetW-1:0] OffNData = 8'h08;
  localparam logic [OffsetW-1:0] OffDetect = 8'h0c;
  localparam logic [OffsetW-1:0] OffLoop = 8'h10;
  localparam logic [OffsetW-1:0] OffInterp = 8'h14;
  localparam logic [OffsetW-1:0] OffApply = 8'h18;
  localparam logic [OffsetW-1:0] OffStatus = 8'h1c;
  localparam logic [OffsetW-1:0] OffFracOffset = 8'h20;
  localparam logic [OffsetW-1:0] OffIntOffset = 8'h24;
  localparam logic [OffsetW-1:0] OffFreqLoop = 8'h28;
  localparam logic [OffsetW-1:0] OffTimeLoop = 8'h2c;
  localparam logic [OffsetW-1:0] OffNoiseVar = 8'h30;
  localparam logic [OffsetW-1:0] OffNcoWord = 8'h34;
  localparam logic [OffsetW-1:0] OffInFlight = 8'h38;
  localparam logic [OffsetW-1:0] OffCntClear = 8'h60;

  // counter and cause numbering
  localparam int unsigned CntFrames = 0;
  localparam int unsigned CntDelivered = 1;
  localparam int unsigned CntOutDrop = 2;
  localparam int unsigned CntFftDrop = 3;
  localparam int unsigned CntDiscard = 4;
  localparam int unsigned CntSlip = 5;
  localparam int unsigned CntLockLoss = 6;
  localparam int unsigned CntRsearchFail = 7;

  localparam int unsigned CauseFrame = 0;
  localparam int unsigned CauseLockLoss = 1;
  localparam int unsigned CauseOutDrop = 2;
  localparam int unsigned CauseFftDrop = 3;
  localparam int unsigned CauseCfgErr = 4;
  localparam int unsigned CauseRsearchFail = 5;

  // shadow reset values, also the applied configuration after reset
  localparam logic [DataIdxW-1:0] NDataReset = 8'd4;
  localparam logic [15:0] ThresholdReset = 16'h4000;
  localparam logic [3:0] FailLimitReset = 4'd3;
  localparam logic [3:0] KpShiftReset = 4'd2;
  localparam logic [3:0] KiShiftReset = 4'd6;

  localparam int unsigned HoldoffW = 13;
  localparam logic [HoldoffW-1:0] HoldoffClocks = HoldoffW'(ClocksPerSymbol - 1);
  localparam int unsigned FlightW = 8;
  localparam logic [FlightW-1:0] FlightMax = '1;
  localparam int unsigned GapDepth = 8;
  localparam int unsigned CountW = 32;

  localparam carrier_cfg_t CfgReset = '{
      enable: 1'b0,
      center_freq: '0,
      n_data: NDataReset,
      det_threshold: ThresholdReset,
      fail_limit: FailLimitReset,
      freq_kp_shift: KpShiftReset,
      freq_ki_shift: KiShiftReset,
      time_kp_shift: KpShiftReset,
      time_ki_shift: KiShiftReset,
      interp_set: 2'd0
  };

  carrier_cfg_t shadow_q;
  carrier_cfg_t shadow_d;
  carrier_cfg_t cfg_q;
  carrier_cfg_t cfg_d;
  epoch_t epoch_q;
  logic restart_q;
  logic [HoldoffW-1:0] holdoff_q;
  logic [HoldoffW-1:0] holdoff_d;
  logic apply_pending_q;
  logic restart_pending_q;
  logic nd_error_q;
  logic plan_wait_q;
  logic plan_error_new;
  logic [FlightW-1:0] flight_q;
  logic [FlightW-1:0] flight_d;
  logic [FlightW-1:0] discard_amount;
  logic [GapDepth-1:0] gap_mark_q;
  logic [GapDepth-1:0] gap_mark_d;
  logic gap_now;
  logic gap_set_q;

  logic [ApbDataW-1:0] write_word;
  logic apply_write;
  logic apply_request;
  logic restart_request;
  logic holdoff_done;
  logic nd_valid;
  logic apply_go;
  logic apply_refuse;
  logic restart_go;
  logic [NumCounters-1:0] clear;
  logic [NumCounters-1:0][FlightW-1:0] increment;
  logic [NumCounters-1:0][CountW-1:0] count;

  // shadow writes merge the strobed bytes into the read value
  assign write_word = (rdata_o & ~wmask_i) | (wdata_i & wmask_i);

  always_comb begin
    shadow_d = shadow_q;
    if (write_i) begin
      unique case (offset_i)
        OffCtrl: shadow_d.enable = write_word[0];
        OffCenterFreq: shadow_d.center_freq = write_word;
        OffNData: shadow_d.n_data = write_word[DataIdxW-1:0];
        OffDetect: begin
          shadow_d.det_threshold = write_word[15:0];
          shadow_d.fail_limit = write_word[19:16];
        end
        OffLoop: begin
          shadow_d.freq_kp_shift = write_word[3:0];
          shadow_d.freq_ki_shift = write_word[7:4];
          shadow_d.time_kp_shift = write_word[11:8];
          shadow_d.time_ki_shift = write_word[15:12];
        end
        OffInterp: shadow_d.interp_set = write_word[1:0];
        default: ;
      endcase
    end
  end

  // apply and restart requests
  assign apply_write = write_i && (offset_i == OffApply) && wdata_i[0] && wmask_i[0];
  assign apply_request = apply_pending_q || apply_write;
  assign restart_request = restart_pending_q || events_i.restart_req;
  assign holdoff_done = (holdoff_q == '0);
  assign nd_valid = (shadow_d.n_data[1:0] == 2'd0) && (shadow_d.n_data >= DataIdxW'(MinDataSymbols))
      && (shadow_d.n_data <= DataIdxW'(MaxDataSymbols));
  assign apply_go = apply_request && holdoff_done && nd_valid;
  assign apply_refuse = apply_request && holdoff_done && !nd_valid;
  assign restart_go = holdoff_done && (apply_go || restart_request);

  always_comb begin
    cfg_d = cfg_q;
    if (apply_go) begin
      cfg_d = shadow_d;
    end
  end

  always_comb begin
    holdoff_d = holdoff_q;
    if (restart_go) begin
      holdoff_d = HoldoffClocks;
    end else if (!holdoff_done) begin
      holdoff_d = holdoff_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= CfgReset;
      cfg_q <= CfgReset;
      epoch_q <= '0;
      restart_q <= 1'b0;
      holdoff_q <= '0;
      apply_pending_q <= 1'b0;
      restart_pending_q <= 1'b0;
      nd_error_q <= 1'b0;
      plan_wait_q <= 1'b0;
    end else begin
      shadow_q <= shadow_d;
      cfg_q <= cfg_d;
      restart_q <= restart_go;
      holdoff_q <= holdoff_d;
      apply_pending_q <= apply_request && !holdoff_done;
      restart_pending_q <= restart_request && !holdoff_done;
      if (restart_q) begin
        plan_wait_q <= 1'b1;
      end else if (plan_i.ok || plan_i.error) begin
        plan_wait_q <= 1'b0;
      end
      if (restart_go) begin
        epoch_q <= epoch_q + 1'b1;
      end
      if (apply_refuse) begin
        nd_error_q <= 1'b1;
      end else if (apply_go) begin
        nd_error_q <= 1'b0;
      end
    end
  end

  // The planner clears its output in the clock after a restart and shows the new plan three clocks
  // later, so the first plan seen after a restart is the new one. A disabled carrier's center is
  // not used, so its plan raises no error.
  assign plan_error_new = plan_wait_q && !restart_q && plan_i.error && cfg_q.enable;

  assign cfg_o = cfg_q;
  assign restart_o = restart_q;
  assign epoch_o = epoch_q;

  // data symbols in flight, the events of a restart clock still belong to the old epoch
  always_comb begin
    logic signed [FlightW+1:0] next;
    logic [FlightW-1:0] settled;
    next = $signed({2'b00, flight_q}) + (FlightW + 2)'(events_i.data_start) -
        (FlightW + 2)'(events_i.out_admit) - (FlightW + 2)'(events_i.out_drop) -
        (FlightW + 2)'(events_i.fft_drop_data);
    if (next < 0) begin
      settled = '0;
    end else if (next > $signed({2'b00, FlightMax})) begin
      settled = FlightMax;
    end else begin
      settled = next[FlightW-1:0];
    end
    discard_amount = restart_q ? settled : '0;
    flight_d = restart_q ? '0 : settled;
  end

  // Gap marks, one bit per in-flight position with the oldest in bit 0. A transform drop marks
  // the position after the symbols still ahead of it, so the flag lands on the dropped symbol's
  // successor and not on an older symbol.
  always_comb begin
    gap_mark_d = gap_mark_q;
    if (events_i.out_admit || events_i.out_drop) begin
      gap_mark_d = gap_mark_q >> 1;
    end
    if (events_i.fft_drop_data) begin
      if (flight_d >= FlightW'(GapDepth)) begin
        gap_mark_d[GapDepth-1] = 1'b1;
      end else begin
        gap_mark_d[flight_d[$clog2(GapDepth)-1:0]] = 1'b1;
      end
    end
    gap_now = gap_mark_d[0];
    gap_mark_d[0] = 1'b0;
    if (restart_q) begin
      gap_mark_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q   <= '0;
      gap_mark_q <= '0;
      gap_set_q  <= 1'b0;
    end else begin
      flight_q   <= flight_d;
      gap_mark_q <= gap_mark_d;
      gap_set_q  <= (discard_amount != '0) || gap_now;
    end
  end

  assign gap_set_o = gap_set_q;

  // counters
  assign clear = (write_i && (offset_i == OffCntClear)) ? NumCounters'(wdata_i & wmask_i) : '0;

  always_comb begin
    increment = '0;
    increment[CntFrames] = FlightW'(events_i.frame_detected);
    increment[CntDelivered] = FlightW'(events_i.delivered);
    increment[CntOutDrop] = FlightW'(events_i.out_drop);
    increment[CntFftDrop] = FlightW'(events_i.fft_drop);
    increment[CntDiscard] = discard_amount;
    increment[CntSlip] = FlightW'(events_i.slip);
    increment[CntLockLoss] = FlightW'(events_i.lock_loss);
    increment[CntRsearchFail] = FlightW'(events_i.rsearch_fail);
  end

  for (genvar k = 0; k < NumCounters; k++) begin : g_counter
    iw_csr_counter #(
        .Width(CountW),
        .IncW (FlightW)
    ) u_counter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear[k]),
        .inc_i  (increment[k]),
        .count_o(count[k])
    );
  end

  // interrupt causes
  always_comb begin
    cause_o = '0;
    cause_o[CauseFrame] = events_i.frame_detected;
    cause_o[CauseLockLoss] = events_i.lock_loss;
    cause_o[CauseOutDrop] = events_i.out_drop;
    cause_o[CauseFftDrop] = events_i.fft_drop;
    cause_o[CauseCfgErr] = apply_refuse || plan_error_new;
    cause_o[CauseRsearchFail] = events_i.rsearch_fail;
  end

  // read side
  always_comb begin
    mapped_o = 1'b1;
    read_only_o = 1'b1;
    rdata_o = '0;
    unique casez (offset_i)
      OffCtrl: begin
        read_only_o = 1'b0;
        rdata_o = ApbDataW'(shadow_q.enable);
      end
      OffCenterFreq: begin
        read_only_o = 1'b0;
        rdata_o = shadow_q.center_freq;
      end
      OffNData: begin
        read_only_o = 1'b0;
        rdata_o = ApbDataW'(shadow_q.n_data);
      end
      OffDetect: begin
        read_only_o = 1'b0;
        rdata_o = {12'd0, shadow_q.fail_limit, shadow_q.det_threshold};
      end
      OffLoop: begin
        read_only_o = 1'b0;
        rdata_o = {
          16'd0,
          shadow_q.time_ki_shift,
          shadow_q.time_kp_shift,
          shadow_q.freq_ki_shift,
          shadow_q.freq_kp_shift
        };
      end
      OffInterp: begin
        read_only_o = 1'b0;
        rdata_o = ApbDataW'(shadow_q.interp_set);
      end
      OffApply: begin
        read_only_o = 1'b0;
        rdata_o = ApbDataW'(apply_pending_q);
      end
      OffStatus: begin
        rdata_o = {
          12'd0,
          epoch_q,
          3'd0,
          plan_i.invert,
          plan_i.stage2,
          plan_i.stage1,
          1'b0,
          restart_pending_q,
          cfg_q.enable,
          nd_error_q,
          plan_i.error,
          plan_i.ok,
          sync_status_i.state
        };
      end
      OffFracOffset: rdata_o = ApbDataW'(sync_status_i.frac_offset);
      OffIntOffset: rdata_o = ApbDataW'(sync_status_i.int_offset);
      OffFreqLoop: rdata_o = ApbDataW'(sync_status_i.freq_loop);
      OffTimeLoop: rdata_o = ApbDataW'(sync_status_i.time_loop);
      OffNoiseVar: rdata_o = noise_var_i;
      OffNcoWord: rdata_o = plan_i.nco_word;
      OffInFlight: rdata_o = ApbDataW'(flight_q);
      // counters at 0x40 .. 0x5c
      8'b010?_??00: rdata_o = count[offset_i[4:2]];
      OffCntClear: read_only_o = 1'b0;
      default: mapped_o = 1'b0;
    endcase
  end

  // checks
  `IW_ASSERT(restart_spacing_a, restart_q |-> (holdoff_q == HoldoffClocks))
  `IW_ASSERT(restart_bumps_epoch_a, restart_q |-> (epoch_q == $past(epoch_q) + 1'b1))
  `IW_ASSERT(epoch_only_on_restart_a, !restart_q |-> $stable(epoch_q))
  `IW_ASSERT(cfg_only_on_restart_a, !restart_q |-> $stable(cfg_q))
  `IW_ASSERT(no_restart_in_holdoff_a, (holdoff_q != '0) |-> !restart_go)
  `IW_ASSERT(one_leave_per_clock_a, !(events_i.out_admit && events_i.out_drop))
  `IW_ASSERT(applied_nd_valid_a,
             cfg_q.n_data[1:0] == 2'd0 && cfg_q.n_data >= 8'd4 && cfg_q.n_data <= 8'd252)
  `IW_PROVE(restart_spacing_p, !restart_q || (holdoff_q == HoldoffClocks))
  `IW_PROVE(no_restart_in_holdoff_p, (holdoff_q == '0) || !restart_go)

endmodule
