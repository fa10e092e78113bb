module iw_fe_ap_single #(
    parameter int unsigned DataW = 20,
    parameter int unsigned CoefFracW = 14,
    parameter longint unsigned Coef = 64'd8192,
    // halfband coefficient taken while halfband_i is set, zero for a bandpass-only section
    parameter longint unsigned HbCoef = 64'd0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    halfband_i,
    input  logic                    odd_pair_i,
    input  logic signed [DataW-1:0] data_i,
    output logic signed [DataW-1:0] data_o
);

  `include "iw_assert.svh"

  localparam int unsigned SumW = DataW + CoefFracW + 2;
  localparam int unsigned DifferenceW = DataW + 1;
  localparam bit Dual = HbCoef != 0;

  typedef logic signed [SumW-1:0] sum_t;

  logic signed [      DataW-1:0] input_q;
  logic signed [DifferenceW-1:0] difference_d;
  logic signed [DifferenceW-1:0] difference_q;
  logic signed [      DataW-1:0] output_d;
  logic signed [      DataW-1:0] output_q;
  sum_t                          addend;

  // The mode and step enables are registered in every section, so that no select fans out to all
  // sections of a carrier. The mode lags the plan by a clock, which is harmless because a new
  // plan starts from cleared sections with zero input.
  logic                          halfband_q;
  logic                          step_q;
  logic                          middle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halfband_q <= 1'b0;
      step_q     <= 1'b0;
      middle_q   <= 1'b0;
    end else begin
      halfband_q <= Dual && halfband_i;
      step_q     <= (Dual && halfband_i) || !odd_pair_i;
      middle_q   <= (Dual && halfband_i) || odd_pair_i;
    end
  end

  // bandpass difference y[n-1] - x[n], registered halfway through the two-clock step
  assign difference_d = DifferenceW'(output_q) - DifferenceW'(input_q);

  // addend 2^14 x[n-1], or the halfband feed-forward C x[n] + 2^14 x[n-1]
  if (Dual) begin : g_feed
    logic signed [DataW-1:0] feed_input;
    sum_t                    feed_d;
    sum_t                    addend_q;

    assign feed_input = halfband_q ? data_i : '0;

    iw_fe_cmul #(
        .InW (DataW),
        .OutW(SumW),
        .Coef(HbCoef)
    ) u_input_mul (
        .data_i     (feed_input),
        .carry_i    (1'b0),
        .alternate_i(1'b0),
        .addend_i   (SumW'(input_q) <<< CoefFracW),
        .sum_o      (feed_d)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        addend_q <= '0;
      end else if (clear_i) begin
        addend_q <= '0;
      end else if (step_q) begin
        addend_q <= feed_d;
      end
    end

    assign addend = addend_q;
  end else begin : g_previous
    logic signed [DataW-1:0] previous_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        previous_q <= '0;
      end else if (clear_i) begin
        previous_q <= '0;
      end else if (step_q) begin
        previous_q <= input_q;
      end
    end

    assign addend = SumW'(previous_q) <<< CoefFracW;
  end

  // loop: addend - C d, or addend - C y[n-1] for the halfband
  logic signed [DifferenceW-1:0] operand;
  sum_t                          sum;

  assign operand = halfband_q ? DifferenceW'(output_q) : difference_q;

  iw_fe_cmul #(
      .InW    (DifferenceW),
      .OutW   (SumW),
      .Coef   (Coef),
      .AltCoef(HbCoef),
      .Negate (1'b1)
  ) u_loop_mul (
      .data_i     (operand),
      .carry_i    (1'b0),
      .alternate_i(halfband_q),
      .addend_i   (addend),
      .sum_o      (sum)
  );

  logic signed [DataW-1:0] unused_base;
  logic                    unused_carry;

  iw_fe_quantize #(
      .SumW  (SumW),
      .ShiftW(CoefFracW),
      .DataW (DataW)
  ) u_quantize (
      .sum_i  (sum),
      .data_o (output_d),
      .base_o (unused_base),
      .carry_o(unused_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_q      <= '0;
      difference_q <= '0;
      output_q     <= '0;
    end else if (clear_i) begin
      input_q      <= '0;
      difference_q <= '0;
      output_q     <= '0;
    end else begin
      if (step_q) begin
        input_q  <= data_i;
        output_q <= output_d;
      end
      if (middle_q) begin
        difference_q <= difference_d;
      end
    end
  end

  assign data_o = output_q;

  // a bandpass step never loads the difference in the same clock
  `IW_ASSERT(StepApart, halfband_q || !(step_q && middle_q))

endmodule
