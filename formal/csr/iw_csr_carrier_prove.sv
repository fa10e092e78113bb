module iw_csr_carrier_prove
  import iw_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic         [         7:0] offset_i,
    input logic                        write_i,
    input logic         [ApbDataW-1:0] wdata_i,
    input logic         [ApbDataW-1:0] wmask_i,
    input fe_plan_t                    plan_i,
    input sync_status_t                sync_status_i,
    input logic         [  NoiseW-1:0] noise_var_i,
    input carrier_evt_t                events_i
);

  `include "iw_assert.svh"
  `include "iw_formal.svh"

  localparam int unsigned SinceW = 14;
  localparam logic [SinceW-1:0] Spacing = SinceW'(ClocksPerSymbol);
  localparam logic [7:0] OffInFlight = 8'h38;
  localparam int unsigned FlightW = 8;

  // reset in the first clock only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk_i) rst_ni == started_q);

  logic mapped;
  logic read_only;
  logic [ApbDataW-1:0] rdata;
  carrier_cfg_t cfg;
  logic restart;
  epoch_t epoch;
  logic gap_set;
  logic [5:0] cause;
  carrier_evt_t events;

  iw_csr_carrier u_carrier (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .offset_i     (offset_i),
      .write_i      (write_i),
      .wdata_i      (wdata_i),
      .wmask_i      (wmask_i),
      .mapped_o     (mapped),
      .read_only_o  (read_only),
      .rdata_o      (rdata),
      .cfg_o        (cfg),
      .restart_o    (restart),
      .epoch_o      (epoch),
      .plan_i       (plan_i),
      .sync_status_i(sync_status_i),
      .noise_var_i  (noise_var_i),
      .events_i     (events),
      .gap_set_o    (gap_set),
      .cause_o      (cause)
  );

  // clocks since the last restart, saturating
  logic [SinceW-1:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= Spacing;
    end else if (restart) begin
      since_q <= SinceW'(1);
    end else if (since_q != Spacing) begin
      since_q <= since_q + 1'b1;
    end
  end

  // age of the oldest restart request not yet served
  logic [SinceW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (restart) begin
      wait_q <= SinceW'(events_i.restart_req);
    end else if ((wait_q != '0) || events_i.restart_req) begin
      wait_q <= (wait_q == '1) ? wait_q : wait_q + 1'b1;
    end
  end

  // epoch and configuration move with a restart only
  epoch_t epoch_q;
  carrier_cfg_t cfg_q;

  always_ff @(posedge clk_i) begin
    epoch_q <= epoch;
    cfg_q   <= cfg;
  end

  // in-flight model, events balanced as the stream rules give them; the events of a restart clock
  // belong to the symbols before the restart
  localparam int unsigned SeqW = 4;
  localparam int unsigned GapDepth = 8;

  logic [  FlightW:0] flight_q;
  logic [FlightW+1:0] flight_next;
  logic [FlightW+1:0] flight_try;
  logic events_ok;

  // Events that would leave 0 to 255, admit and drop one symbol at once, or drop a transform
  // behind eight older symbols are withheld. The clamp at eight places is not modeled.
  assign flight_try = (FlightW + 2)'(flight_q) + (FlightW + 2)'(events_i.data_start)
      - (FlightW + 2)'(events_i.out_admit) - (FlightW + 2)'(events_i.out_drop)
      - (FlightW + 2)'(events_i.fft_drop_data);
  assign events_ok = !flight_try[FlightW+1] && (flight_try <= (FlightW + 2)'(2 ** FlightW - 1))
      && !(events_i.out_admit && events_i.out_drop)
      && (!events_i.fft_drop_data || (flight_try < GapDepth));

  always_comb begin
    events = events_i;
    if (!events_ok) begin
      events.data_start = 1'b0;
      events.out_admit = 1'b0;
      events.out_drop = 1'b0;
      events.fft_drop_data = 1'b0;
    end
  end

  assign flight_next = events_ok ? flight_try : (FlightW + 2)'(flight_q);

  // Gap flags by sequence number, head_q being the oldest symbol in flight. A transform drop flags
  // the symbol that follows the older ones still in flight.
  logic [SeqW-1:0] head_q, head_d;
  logic [2**SeqW-1:0] flag_q, flag_d;
  logic gap_now;
  logic leave;

  assign leave = events.out_admit || events.out_drop;

  always_comb begin
    head_d = head_q + SeqW'(leave);
    flag_d = flag_q;
    if (events.fft_drop_data) begin
      flag_d[head_d+SeqW'(flight_next)] = 1'b1;
    end
    gap_now = flag_d[head_d];
    flag_d[head_d] = 1'b0;
    if (restart) begin
      flag_d = '0;
    end
  end

  logic gap_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      head_q <= '0;
      flag_q <= '0;
      gap_expected_q <= 1'b0;
    end else begin
      flight_q <= restart ? '0 : flight_next[FlightW:0];
      head_q <= head_d;
      flag_q <= flag_d;
      gap_expected_q <= (restart && (flight_next != '0)) || gap_now;
    end
  end

  // the flags seen from the head, and nothing flagged outside the eight places
  logic [2**SeqW-1:0] flag_turned;
  assign flag_turned = (flag_q >> head_q) | (flag_q << (2 ** SeqW - 32'(head_q)));

  logic started_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_run_q <= 1'b0;
    end else begin
      started_run_q <= 1'b1;
    end
  end

  // helper invariants that make the properties inductive
  logic [SinceW:0] since_plus_holdoff;
  logic [SinceW:0] wait_plus_holdoff;

  assign since_plus_holdoff = (SinceW + 1)'(since_q) + (SinceW + 1)'(u_carrier.holdoff_q);
  assign wait_plus_holdoff  = (SinceW + 1)'(wait_q) + (SinceW + 1)'(u_carrier.holdoff_q);

  `IW_PROVE(since_range_p, since_q <= Spacing)
  `IW_PROVE(holdoff_range_p, u_carrier.holdoff_q <= 13'(ClocksPerSymbol - 1))
  `IW_PROVE(
      holdoff_since_p,
      restart || (u_carrier.holdoff_q == '0) || (since_plus_holdoff == (SinceW + 1)'(ClocksPerSymbol - 1)))
  `IW_PROVE(holdoff_done_p, (u_carrier.holdoff_q != '0) || (since_q >= Spacing - 1'b1))
  `IW_PROVE(wait_pending_p, (wait_q == '0) || restart || u_carrier.restart_pending_q)
  `IW_PROVE(
      wait_bound_p,
      !u_carrier.restart_pending_q || (wait_plus_holdoff <= (SinceW + 1)'(ClocksPerSymbol - 1)))
  `IW_PROVE(flight_match_p, (u_carrier.flight_q == flight_q[FlightW-1:0]) && !flight_q[FlightW])
  `IW_PROVE(gap_match_p, u_carrier.gap_set_q == gap_expected_q)
  `IW_PROVE(marks_match_p, u_carrier.gap_mark_q == flag_turned[GapDepth-1:0])
  `IW_PROVE(flags_in_reach_p, flag_turned[2**SeqW-1:GapDepth] == '0)

  `IW_CHECK(restart_spacing_a, restart |-> (since_q == Spacing))
  `IW_CHECK(restart_served_a, wait_q <= Spacing)
  `IW_CHECK(epoch_steps_a, started_run_q |-> (epoch == epoch_q + epoch_t'(restart)))
  `IW_CHECK(cfg_held_a, started_run_q |-> restart || (cfg == cfg_q))
  `IW_CHECK(flight_count_a, write_i || (offset_i != OffInFlight) || (rdata == ApbDataW'(flight_q)))
  `IW_CHECK(gap_set_a, gap_set == gap_expected_q)

  `IW_PROVE(restart_spacing_p, !restart || (since_q == Spacing))
  `IW_PROVE(restart_served_p, wait_q <= Spacing)
  `IW_PROVE(epoch_steps_p, !started_run_q || (epoch == epoch_q + epoch_t'(restart)))
  `IW_PROVE(cfg_held_p, !started_run_q || restart || (cfg == cfg_q))
  `IW_PROVE(flight_count_p, write_i || (offset_i != OffInFlight) || (rdata == ApbDataW'(flight_q)))
  `IW_PROVE(gap_set_p, gap_set == gap_expected_q)

endmodule
