module iw_fe_unfold_prove #(
    parameter int unsigned DataW = 8,
    parameter int unsigned CoefFracW = 3,
    parameter longint unsigned Coef = 64'd7,
    // one guard bit drops both digits of C^2 below 2^4, so both correction bits are exercised
    parameter int unsigned GuardW = 1
) (
    input logic                  clk_i,
    input logic [1:0][DataW-1:0] data_i
);

  localparam int unsigned ShiftW = 2 * CoefFracW;
  localparam int unsigned SumW = DataW + ShiftW + 2;
  localparam logic signed [SumW-1:0] CoefShifted = SumW'(Coef << CoefFracW);
  localparam logic signed [SumW-1:0] Complement = SumW'((64'd1 << ShiftW) - Coef * Coef);
  localparam int unsigned DropW = ShiftW - GuardW;
  localparam int unsigned LoopW = DataW + GuardW + 2;
  localparam logic signed [SumW-1:0] HalfStep = SumW'(64'd1 << (DropW - 1));
  localparam logic signed [LoopW-1:0] MaxValue = LoopW'((64'sd1 <<< (DataW - 1)) - 1);
  localparam logic signed [LoopW-1:0] MinValue = -LoopW'(64'sd1 <<< (DataW - 1));

  typedef logic [1:0][DataW-1:0] pair_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [LoopW-1:0] loop_t;
  typedef int digits_t[2*CoefFracW+1];

  // canonic signed-digit form of C^2, lowest position first
  function automatic digits_t square_digits();
    digits_t digits;
    longint signed rest;
    rest = longint'(Coef * Coef);
    for (int position = 0; position <= 2 * CoefFracW; position++) begin
      digits[position] = 0;
      if (rest % 2 != 0) begin
        digits[position] = 2 - int'(rest % 4);
        rest = rest - longint'(digits[position]);
      end
      rest = rest / 2;
    end
    return digits;
  endfunction

  localparam digits_t Digits = square_digits();

  logic rst_ni;

  assign rst_ni = 1'b1;

  pair_t section_out;

  iw_fe_ap_lookahead #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (Coef),
      .GuardW   (GuardW)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(data_i),
      .data_o(section_out)
  );

  function automatic sum_t ext(logic [DataW-1:0] value);
    return SumW'(signed'(value));
  endfunction

  // The feed-forward term is written with the difference x[n] - x[n-2], the same integer as the
  // three-product form. With the three products the proof had not finished after five minutes.
  function automatic logic [DataW:0] difference(logic [DataW-1:0] now, logic [DataW-1:0] oldest);
    return (DataW + 1)'(signed'(now)) - (DataW + 1)'(signed'(oldest));
  endfunction

  function automatic sum_t last_term(logic [DataW-1:0] last);
    return Complement * ext(last);
  endfunction

  // v[n] rounded to the guard grid
  function automatic loop_t feed(logic [DataW-1:0] now, logic [DataW-1:0] last,
                                 logic [DataW-1:0] oldest);
    sum_t exact;
    exact = CoefShifted * (ext(now) - ext(oldest)) + last_term(last) + HalfStep;
    return exact[SumW-1:DropW];
  endfunction

  // one output of the quantized recursion, each digit of C^2 y[n-2] floored to the guard grid
  function automatic logic [DataW-1:0] step(loop_t feed_value, logic [DataW-1:0] older);
    loop_t sum;
    loop_t term;
    loop_t truncated;
    sum = feed_value;
    for (int position = 0; position <= 2 * CoefFracW; position++) begin
      if (Digits[position] != 0) begin
        term = Digits[position] > 0 ? LoopW'(signed'(older)) : -LoopW'(signed'(older));
        if (position >= DropW) begin
          term = term <<< (position - DropW);
        end else begin
          term = term >>> (DropW - position);
        end
        sum = sum + term;
      end
    end
    truncated = sum >>> GuardW;
    if (sum < 0 && sum[GuardW-1:0] != '0) truncated = truncated + LoopW'(1);
    if (truncated > MaxValue) return MaxValue[DataW-1:0];
    if (truncated < MinValue) return MinValue[DataW-1:0];
    return truncated[DataW-1:0];
  endfunction

  // serial form: samples x[2k], x[2k+1] wait in pending, x[2k-2], x[2k-1] in history and
  // x[2k-4], x[2k-3] in oldest, as the section's operand stage delays the feed-forward term;
  // the section's output register delays the result by one more clock
  pair_t oldest_q;
  pair_t history_q;
  pair_t pending_q;
  pair_t output_q;
  pair_t output_d;
  pair_t output_late_q;
  loop_t feed_now0;
  loop_t feed_now1;
  logic  first_q = 1'b1;

  assign feed_now0 = feed(history_q[0], oldest_q[1], oldest_q[0]);
  assign feed_now1 = feed(history_q[1], history_q[0], oldest_q[1]);

  always_comb begin
    output_d[0] = step(feed_now0, output_q[0]);
    output_d[1] = step(feed_now1, output_q[1]);
  end

  always_ff @(posedge clk_i) begin
    oldest_q      <= history_q;
    history_q     <= pending_q;
    pending_q     <= data_i;
    output_q      <= output_d;
    output_late_q <= output_q;
    first_q       <= 1'b0;
  end

  // the section holds its loop value as a base and an increment
  function automatic logic [DataW-1:0] loop_value(int phase);
    return u_dut.base_q[phase] + DataW'(u_dut.carry_q[phase]);
  endfunction

  // correction bits that belong to a base and an increment
  function automatic logic [DropW-1:0] fix_value(int phase);
    logic [DropW-1:0] fix;
    logic [DataW-1:0] mask;
    fix = '0;
    for (int position = 0; position < DropW; position++) begin
      mask = '0;
      for (int bit_index = 0; bit_index < DataW; bit_index++) begin
        mask[bit_index] = bit_index < DropW - position;
      end
      if (Digits[position] > 0) begin
        fix[position] = u_dut.carry_q[phase] && (u_dut.base_q[phase] & mask) == mask;
      end else if (Digits[position] < 0) begin
        fix[position] = u_dut.carry_q[phase] || (u_dut.base_q[phase] & mask) != '0;
      end
    end
    return fix;
  endfunction

  // any common starting state
  always_comb begin
    if (first_q) begin
      assume (u_dut.previous_q == pending_q);
      assume (u_dut.difference_q[0] == difference(pending_q[0], history_q[0]));
      assume (u_dut.difference_q[1] == difference(pending_q[1], history_q[1]));
      assume (u_dut.last_q[0] == last_term(history_q[1]));
      assume (u_dut.last_q[1] == last_term(pending_q[0]));
      assume (u_dut.feed_q[0] == feed_now0);
      assume (u_dut.feed_q[1] == feed_now1);
      assume (loop_value(0) == output_q[0]);
      assume (loop_value(1) == output_q[1]);
      assume (!u_dut.carry_q[0] || u_dut.base_q[0][DataW-1]);
      assume (!u_dut.carry_q[1] || u_dut.base_q[1][DataW-1]);
      assume (u_dut.fix_q[0] == fix_value(0));
      assume (u_dut.fix_q[1] == fix_value(1));
      assume (u_dut.output_q == output_late_q);
    end
  end

  always_comb begin
    assert (section_out == output_late_q);
    assert (loop_value(0) == output_q[0]);
    assert (loop_value(1) == output_q[1]);
    assert (!u_dut.carry_q[0] || u_dut.base_q[0][DataW-1]);
    assert (!u_dut.carry_q[1] || u_dut.base_q[1][DataW-1]);
    assert (u_dut.fix_q[0] == fix_value(0));
    assert (u_dut.fix_q[1] == fix_value(1));
    assert (u_dut.previous_q == pending_q);
    assert (u_dut.difference_q[0] == difference(pending_q[0], history_q[0]));
    assert (u_dut.difference_q[1] == difference(pending_q[1], history_q[1]));
    assert (u_dut.last_q[0] == last_term(history_q[1]));
    assert (u_dut.last_q[1] == last_term(pending_q[0]));
    assert (u_dut.feed_q[0] == feed_now0);
    assert (u_dut.feed_q[1] == feed_now1);
  end

endmodule
