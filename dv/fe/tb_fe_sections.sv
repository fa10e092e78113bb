module tb_fe_sections;
  import iw_fe_coef_pkg::*;

  localparam int unsigned DataW = 20;
  localparam longint unsigned LoopCoef = 64'(HbCoef[1][2]);
  localparam longint unsigned SerialCoef = 64'(BpCoef[3][2]);
  localparam longint unsigned PairedCoef = 64'(BpCoef[1][2]);
  localparam int unsigned ShiftW = 2 * CoefFracW;
  localparam int unsigned SumW = DataW + ShiftW + 2;
  // clocks of zero input after which the sections are zero, from |a| and the word width
  localparam int unsigned SerialBound = 360;
  localparam int unsigned LookaheadBound = 100;
  // exact comparison: two clocks of inputs scaled by 2^(4 CoefFracW)
  localparam int unsigned ExactDepth = 2;
  localparam int unsigned ScaleW = 2 * ExactDepth * CoefFracW;
  localparam int unsigned WideW = 8 + ScaleW + 4;
  localparam int unsigned Trials = 4000;

  typedef logic [1:0][DataW-1:0] pair_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [WideW+CoefFracW+4-1:0] exact_t;

  logic clk;
  logic rst_n;
  logic exact_rst_n;
  int   clocks;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // watchdog
  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > 2_000_000) $fatal(1, "watchdog");
  end

  // unfolded section against the serial form of the same recursion
  pair_t loop_in;
  pair_t loop_out;

  iw_fe_ap_lookahead #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (LoopCoef),
      .GuardW   (GuardW)
  ) u_loop (
      .clk_i (clk),
      .rst_ni(rst_n),
      .data_i(loop_in),
      .data_o(loop_out)
  );

  function automatic sum_t ext(logic [DataW-1:0] value);
    return SumW'(signed'(value));
  endfunction

  // canonic signed-digit form, lowest position first
  typedef int digits_t[64];

  function automatic digits_t csd(longint unsigned value);
    digits_t digits;
    longint signed rest;
    rest = longint'(value);
    for (int position = 0; position < 64; position++) begin
      digits[position] = 0;
      if (rest % 2 != 0) begin
        digits[position] = 2 - int'(rest % 4);
        rest = rest - longint'(digits[position]);
      end
      rest = rest / 2;
    end
    return digits;
  endfunction

  localparam int unsigned DropW = ShiftW - GuardW;
  localparam digits_t SquareDigits = csd(LoopCoef * LoopCoef);

  function automatic sum_t floor_shift(sum_t value, int shift);
    return shift >= 0 ? value <<< shift : value >>> (-shift);
  endfunction

  // v[n] rounded to the guard grid, plus the dropped-term product of y[n-2], truncated toward zero
  function automatic logic [DataW-1:0] step(logic [DataW-1:0] now, logic [DataW-1:0] last,
                                            logic [DataW-1:0] oldest, logic [DataW-1:0] older);
    sum_t feed;
    sum_t sum;
    sum_t truncated;
    feed = sum_t'(LoopCoef << CoefFracW) * ext(now) +
        sum_t'((64'd1 << ShiftW) - LoopCoef * LoopCoef) * ext(last) -
        sum_t'(LoopCoef << CoefFracW) * ext(oldest);
    sum = (feed + (sum_t'(1) <<< (DropW - 1))) >>> DropW;
    for (int position = 0; position < 64; position++) begin
      if (SquareDigits[position] != 0) begin
        sum = sum + floor_shift(sum_t'(SquareDigits[position]) * ext(older), position - DropW);
      end
    end
    truncated = sum >>> GuardW;
    if (sum < 0 && sum[GuardW-1:0] != '0) truncated = truncated + SumW'(1);
    if (truncated > sum_t'((1 << (DataW - 1)) - 1)) return DataW'((1 << (DataW - 1)) - 1);
    if (truncated < -sum_t'(1 << (DataW - 1))) return DataW'(1 << (DataW - 1));
    return truncated[DataW-1:0];
  endfunction

  // the serial form sees each pair one clock late, as the section does after its operand stage,
  // and its result is compared one clock later, after the section's output register
  pair_t arriving_q;
  pair_t history_q;
  pair_t pending_q;
  pair_t serial_q;
  pair_t serial_late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arriving_q    <= '0;
      history_q     <= '0;
      pending_q     <= '0;
      serial_q      <= '0;
      serial_late_q <= '0;
    end else begin
      arriving_q    <= loop_in;
      history_q     <= pending_q;
      pending_q     <= arriving_q;
      serial_q[0]   <= step(pending_q[0], history_q[1], history_q[0], serial_q[0]);
      serial_q[1]   <= step(pending_q[1], pending_q[0], history_q[1], serial_q[1]);
      serial_late_q <= serial_q;
    end
  end

  UnfoldMatchesSerial :
  assert property (@(posedge clk) disable iff (!rst_n) loop_out == serial_late_q)
  else $error("unfolded section differs from the serial form");

  // single-multiplier section in both modes against the serial section, clock by clock
  logic [DataW-1:0] single_in;
  logic [DataW-1:0] single_bandpass_out;
  logic [DataW-1:0] single_halfband_out;
  logic [DataW-1:0] single_bandpass_reference;
  logic [DataW-1:0] single_halfband_reference;
  logic             odd_q;
  logic             step_q;
  logic             running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_q     <= 1'b0;
      step_q    <= 1'b0;
      running_q <= 1'b0;
    end else begin
      odd_q     <= !odd_q;
      step_q    <= !odd_q;
      running_q <= 1'b1;
    end
  end

  iw_fe_ap_single #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (SerialCoef),
      .HbCoef   (LoopCoef)
  ) u_single_bandpass (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .clear_i   (1'b0),
      .halfband_i(1'b0),
      .odd_pair_i(odd_q),
      .data_i    (single_in),
      .data_o    (single_bandpass_out)
  );

  iw_fe_ap_serial #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (SerialCoef)
  ) u_single_bandpass_reference (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .clear_i (1'b0),
      .enable_i(step_q),
      .data_i  (single_in),
      .data_o  (single_bandpass_reference)
  );

  iw_fe_ap_single #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (PairedCoef),
      .HbCoef   (LoopCoef)
  ) u_single_halfband (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .clear_i   (1'b0),
      .halfband_i(1'b1),
      .odd_pair_i(odd_q),
      .data_i    (single_in),
      .data_o    (single_halfband_out)
  );

  // the section's mode register holds its reset value in the first clock
  iw_fe_ap_serial #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (LoopCoef)
  ) u_single_halfband_reference (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .clear_i (1'b0),
      .enable_i(running_q),
      .data_i  (single_in),
      .data_o  (single_halfband_reference)
  );

  SingleBandpassMatchesSerial :
  assert property (@(posedge clk) disable iff (!rst_n)
                   single_bandpass_out == single_bandpass_reference)
  else $error("single-multiplier bandpass section differs from the serial section");

  SingleHalfbandMatchesSerial :
  assert property (@(posedge clk) disable iff (!rst_n)
                   single_halfband_out == single_halfband_reference)
  else $error("single-multiplier halfband section differs from the serial section");

  // look-ahead with non-rounding widths against the original serial allpass
  logic   [1:0][      7:0] exact_value;
  logic   [1:0][WideW-1:0] exact_in;
  logic   [1:0][WideW-1:0] exact_out;
  exact_t                  exact_x_q;
  exact_t                  exact_y_q;
  exact_t [1:0]            exact_d;
  exact_t [1:0]            exact_q;
  exact_t [1:0]            exact_late_q;
  exact_t [1:0]            exact_later_q;
  exact_t [1:0]            exact_last_q;
  logic   [1:0]            exact_clean;
  int                      exact_clock;

  for (genvar phase = 0; phase < 2; phase++) begin : g_exact
    assign exact_in[phase] = WideW'(signed'(exact_value[phase])) <<< ScaleW;
  end

  iw_fe_ap_lookahead #(
      .DataW    (WideW),
      .CoefFracW(CoefFracW),
      .Coef     (LoopCoef),
      .GuardW   (GuardW)
  ) u_exact (
      .clk_i (clk),
      .rst_ni(exact_rst_n),
      .data_i(exact_in),
      .data_o(exact_out)
  );

  always_comb begin
    exact_t previous_x;
    exact_t previous_y;
    exact_t sum;
    previous_x = exact_x_q;
    previous_y = exact_y_q;
    for (int phase = 0; phase < 2; phase++) begin
      sum = exact_t'(LoopCoef) * exact_t'(signed'(exact_in[phase])) + (previous_x <<< CoefFracW)
            - exact_t'(LoopCoef) * previous_y;
      exact_clean[phase] = sum[CoefFracW-1:0] == '0;
      exact_d[phase] = sum >>> CoefFracW;
      previous_x = exact_t'(signed'(exact_in[phase]));
      previous_y = exact_d[phase];
    end
  end

  always_ff @(posedge clk or negedge exact_rst_n) begin
    if (!exact_rst_n) begin
      exact_x_q    <= '0;
      exact_y_q    <= '0;
      exact_q      <= '0;
      exact_late_q  <= '0;
      exact_later_q <= '0;
      exact_last_q  <= '0;
      exact_clock   <= 0;
    end else begin
      exact_x_q    <= exact_t'(signed'(exact_in[1]));
      exact_y_q    <= exact_d[1];
      exact_q      <= exact_d;
      exact_late_q  <= exact_q;
      exact_later_q <= exact_late_q;
      exact_last_q  <= exact_later_q;
      exact_clock   <= exact_clock + 1;
    end
  end

  ExactNoRounding :
  assert property (@(posedge clk) disable iff (!exact_rst_n)
                                     exact_clock < ExactDepth |-> exact_clean == 2'b11)
  else $error("serial allpass rounded inside the exact window");

  LookaheadIsExact :
  assert property (@(posedge clk) disable iff (!exact_rst_n)
      exact_clock >= 4 && exact_clock < ExactDepth + 4
      |-> (exact_t'(signed'(exact_out[0])) == exact_last_q[0]
           && exact_t'(signed'(exact_out[1])) == exact_last_q[1]))
  else $error("look-ahead section differs from the exact serial allpass");

  // zero input decays, both section types with the largest coefficient
  logic  [DataW-1:0] decay_serial_in;
  logic  [DataW-1:0] decay_serial_out;
  pair_t             decay_loop_in;
  pair_t             decay_loop_out;
  int                zero_clocks;
  int                serial_zero_after;
  int                loop_zero_after;
  int                serial_worst;
  int                loop_worst;

  iw_fe_ap_serial #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (SerialCoef)
  ) u_decay_serial (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .clear_i (1'b0),
      .enable_i(1'b1),
      .data_i  (decay_serial_in),
      .data_o  (decay_serial_out)
  );

  iw_fe_ap_lookahead #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (LoopCoef),
      .GuardW   (GuardW)
  ) u_decay_loop (
      .clk_i (clk),
      .rst_ni(rst_n),
      .data_i(decay_loop_in),
      .data_o(decay_loop_out)
  );

  logic serial_state_zero;
  logic loop_state_zero;

  assign serial_state_zero = u_decay_serial.input_q == '0 && u_decay_serial.feed_q == '0
                             && u_decay_serial.base_q == '0 && u_decay_serial.carry_q == '0;
  assign loop_state_zero = u_decay_loop.previous_q == '0 && u_decay_loop.difference_q == '0
                           && u_decay_loop.last_q == '0 && u_decay_loop.feed_q == '0
                           && u_decay_loop.base_q == '0 && u_decay_loop.carry_q == '0
                           && u_decay_loop.fix_q == '0
                           && u_decay_loop.output_q == '0;

  SerialDecays :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  zero_clocks >= SerialBound |-> serial_state_zero)
  else $error("serial section not zero %0d clocks after its input", zero_clocks);

  LookaheadDecays :
  assert property (@(posedge clk) disable iff (!rst_n)
                                     zero_clocks >= LookaheadBound |-> loop_state_zero)
  else $error("look-ahead section not zero %0d clocks after its input", zero_clocks);

  always @(posedge clk) begin
    if (rst_n && decay_serial_in == '0 && decay_loop_in == '0) begin
      zero_clocks <= zero_clocks + 1;
      if (serial_state_zero && serial_zero_after < 0) serial_zero_after <= zero_clocks;
      if (loop_state_zero && loop_zero_after < 0) loop_zero_after <= zero_clocks;
    end else begin
      zero_clocks       <= 0;
      serial_zero_after <= -1;
      loop_zero_after   <= -1;
    end
  end

  function automatic logic [DataW-1:0] random_sample(int kind);
    case (kind)
      0: return DataW'($urandom);
      1: return $urandom_range(1) ? DataW'(1 << (DataW - 1)) : DataW'((1 << (DataW - 1)) - 1);
      default: return DataW'(signed'(12'($urandom)) <<< 6);
    endcase
  endfunction

  initial begin
    int seed_value;
    int kind;
    int active;
    int exact_trials;
    int decay_runs;

    if ($value$plusargs("verilator+seed+%d", seed_value)) void'($urandom(seed_value));
    clocks = 0;
    rst_n = 1'b0;
    exact_rst_n = 1'b0;
    loop_in = '0;
    exact_value = '0;
    decay_serial_in = '0;
    decay_loop_in = '0;
    single_in = '0;
    zero_clocks = 0;
    serial_zero_after = -1;
    loop_zero_after = -1;
    serial_worst = 0;
    loop_worst = 0;
    exact_trials = 0;
    decay_runs = 0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    exact_rst_n = 1'b1;

    while (decay_runs < 40 || exact_trials < Trials) begin
      // random burst, then zero input past both bounds
      kind   = int'($urandom_range(2));
      active = int'($urandom_range(64, 1));
      repeat (active) begin
        loop_in = {random_sample(kind), random_sample(kind)};
        single_in = random_sample(kind);
        decay_serial_in = random_sample(kind);
        decay_loop_in = {random_sample(kind), random_sample(kind)};
        @(posedge clk);
        #0.5;
      end
      loop_in = {random_sample(kind), random_sample(kind)};
      decay_serial_in = '0;
      decay_loop_in = '0;
      for (int i = 0; i < SerialBound + 8; i++) begin
        loop_in   = {random_sample(kind), random_sample(kind)};
        single_in = random_sample(kind);
        // a short exact trial from reset every few clocks
        if (i % (ExactDepth + 4) == 0) begin
          exact_rst_n = 1'b0;
          #0.1 exact_rst_n = 1'b1;
          exact_trials++;
        end
        exact_value = {8'($urandom), 8'($urandom)};
        @(posedge clk);
        #0.5;
      end
      if (serial_zero_after > serial_worst) serial_worst = serial_zero_after;
      if (loop_zero_after > loop_worst) loop_worst = loop_zero_after;
      decay_runs++;
    end

    $display("MEASURED fe_sections_exact_trials %0d", exact_trials);
    $display("MEASURED fe_serial_decay_clocks_max %0d (bound %0d)", serial_worst, SerialBound);
    $display("MEASURED fe_lookahead_decay_clocks_max %0d (bound %0d)", loop_worst, LookaheadBound);
    $display("MEASURED fe_sections_clocks %0d", clocks);
    $display("RESULT test-fe-sections PASS");
    $finish;
  end

endmodule
