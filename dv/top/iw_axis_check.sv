module iw_axis_check
  import iw_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   int_rst_i,
    input logic                   check_en_i,
    input logic                   tvalid_i,
    input logic                   tready_i,
    input logic [  AxisDataW-1:0] tdata_i,
    input logic [  AxisUserW-1:0] tuser_i,
    input logic                   tlast_i,
    input logic [   DataIdxW-1:0] n_data_i  [NumCarriers],
    input logic [NumCarriers-1:0] restart_i
);

  localparam int unsigned ContPilot[NumContPilots] = '{
      9,
      81,
      129,
      177,
      228,
      276,
      324,
      363,
      405,
      444,
      492,
      540,
      591,
      639,
      687,
      759
  };

  int errors = 0;
  int symbols[NumCarriers];
  int missing[NumCarriers];
  int gaps[NumCarriers];
  int starts[NumCarriers];
  bit start_gap[NumCarriers];
  int transfers = 0;
  int partial = 0;

  // a stale estimate sets the gap bit with nothing missing, and the drop test checks it itself
  bit stale_gaps = $test$plusargs("stale_gaps");

  axis_user_t user;
  axis_user_t head_q;
  int count_q;

  bit started[NumCarriers];
  bit restarted[NumCarriers];
  logic [FrameW-1:0] last_frame[NumCarriers];
  logic [DataIdxW-1:0] last_index[NumCarriers];

  assign user = axis_user_t'(tuser_i);

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR %0t axis: %s", $time, text);
  endfunction

  function automatic bit is_pilot(input int v, input int m);
    if (v % 12 == 1 + 3 * (m % 4)) return 1'b1;
    foreach (ContPilot[k]) if (ContPilot[k] == v) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int expected_v(input int index);
    return (index < int'(DcIndex)) ? index : index + 1;
  endfunction

  // protocol
  property p_hold;
    @(posedge clk_i) disable iff (int_rst_i || !rst_ni)
      tvalid_i && !tready_i |=> tvalid_i && $stable(
        tdata_i
    ) && $stable(
        tuser_i
    ) && $stable(
        tlast_i
    );
  endproperty

  a_hold :
  assert property (p_hold)
  else fail("tvalid dropped or payload changed while stalled");

  a_reset_valid :
  assert property (@(posedge clk_i) disable iff (!check_en_i) int_rst_i |-> !tvalid_i)
  else fail("tvalid high during internal reset");

  a_known :
  assert property (@(posedge clk_i) disable iff (int_rst_i || !rst_ni) !$isunknown(
      tvalid_i
  ) && (!tvalid_i || !$isunknown(
      {tdata_i, tuser_i, tlast_i}
  )))
  else fail("unknown value on the output stream");

  always_ff @(posedge clk_i) begin
    // symbols admitted before a restart may still follow, so either sequence is accepted
    for (int c = 0; c < NumCarriers; c++) if (restart_i[c]) restarted[c] <= 1'b1;

    if (int_rst_i) begin
      if (count_q != 0) partial++;
      count_q <= 0;
      for (int c = 0; c < NumCarriers; c++) begin
        started[c]   <= 1'b0;
        restarted[c] <= 1'b0;
      end
    end else if (tvalid_i && tready_i && !$isunknown(tuser_i)) begin
      transfers++;

      // symbol head
      if (count_q == 0) begin
        int c;
        int expect_frame;
        int expect_index;
        int jump;
        bit fresh;
        c = int'(user.carrier);
        head_q <= user;
        if (user.data_index >= n_data_i[c])
          fail($sformatf(
               "carrier %0d data_index %0d beyond N_D %0d", c, user.data_index, n_data_i[c]));
        expect_index = int'(last_index[c]) + 1;
        expect_frame = int'(last_frame[c]);
        if (expect_index == int'(n_data_i[c])) begin
          expect_index = 0;
          expect_frame = (expect_frame + 1) % 256;
        end
        jump = ((int'(user.frame) - expect_frame + 256) % 256) * int'(n_data_i[c]) +
            int'(user.data_index) - expect_index;
        // a gap inside frame 0 is a skip, not a new sequence, unless the carrier was restarted
        fresh = !started[c] || (user.frame == 0 && jump != 0 &&
                                (restarted[c] || user.data_index == 0 || last_frame[c] != 0));
        if (fresh) begin
          jump = int'(user.data_index);
          if (user.frame != 0)
            fail($sformatf("carrier %0d starts in frame %0d, not 0", c, user.frame));
          if (jump != 0 && !user.gap)
            fail($sformatf("carrier %0d starts at symbol %0d without gap", c, jump));
          restarted[c] <= 1'b0;
          starts[c]++;
          start_gap[c] = user.gap;
        end else if (jump < 0) begin
          fail($sformatf(
               "carrier %0d symbol %0d/%0d out of order after %0d/%0d",
               c,
               user.frame,
               user.data_index,
               last_frame[c],
               last_index[c]
               ));
        end else if (jump > 0 && !user.gap) begin
          fail($sformatf(
               "carrier %0d skipped %0d symbols before %0d/%0d without gap",
               c,
               jump,
               user.frame,
               user.data_index
               ));
        end else if (jump == 0 && user.gap && !stale_gaps) begin
          fail($sformatf(
               "carrier %0d gap set on %0d/%0d with nothing missing", c, user.frame, user.data_index
               ));
        end
        if (jump > 0) missing[c] += jump;
        if (user.gap) gaps[c]++;
        started[c] <= 1'b1;
        last_frame[c] <= user.frame;
        last_index[c] <= user.data_index;
      end else begin
        if (user.carrier != head_q.carrier || user.frame != head_q.frame ||
            user.data_index != head_q.data_index || user.gap != head_q.gap)
          fail($sformatf(
               "tags changed inside a symbol at transfer %0d (%h, head %h)", count_q, user, head_q
               ));
      end

      // every transfer
      if (int'(user.v) != expected_v(count_q))
        fail(
            $sformatf(
            "transfer %0d of a symbol has v %0d, expected %0d", count_q, user.v, expected_v(count_q)
            ));
      if (user.pilot != is_pilot(int'(user.v), int'(user.data_index)))
        fail($sformatf(
             "pilot flag %0d at v %0d of data symbol %0d", user.pilot, user.v, user.data_index));
      if (tlast_i != (count_q == int'(NumActive) - 1))
        fail($sformatf("tlast %0d at transfer %0d of a symbol", tlast_i, count_q));

      if (count_q == int'(NumActive) - 1 || tlast_i) begin
        count_q <= 0;
        symbols[int'(head_q.carrier)]++;
      end else begin
        count_q <= count_q + 1;
      end
    end
  end

endmodule
