module iw_ddc_hb1
  import iw_pkg::*;
  import iw_ddc_coef_pkg::*;
  import iw_ddc_pkg::*;
#(
    parameter bit FirstAtReset = 1'b1
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      first_i,
    input  mix_cplx_t mix_i,
    output logic      valid_o,
    output hb1_cplx_t data_o
);

  `include "iw_assert.svh"

  localparam int unsigned LineLen = Hb1Taps + 1;
  localparam int unsigned Center = Hb1Taps / 2;
  localparam int unsigned PreW = MixW + 1;
  localparam int unsigned DigitW = Hb1CoefFrac + 2;
  localparam int unsigned Shift = Hb1CoefFrac + GuardBits - Hb1FracBits;

  // Every word is as wide as its exact value needs. Each coefficient is below 2^Hb1CoefFrac in
  // magnitude, the centre tap is 2^Hb1CoefFrac / 2, and the sum of three adds two bits.
  localparam int unsigned ProdW = PreW + Hb1CoefFrac;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned AccW = SumW + 2;
  localparam int unsigned ShiftedW = AccW - Shift;

  typedef logic signed [MixW-1:0] mix_t;
  typedef logic signed [PreW-1:0] pre_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic signed [Hb1W-1:0] out_t;

  logic [Hb1Taps-1:0] select_re_q;
  mix_cplx_t line_q[LineLen];

  mix_t operand[Hb1Taps];

  pre_t pre_q[Hb1Half];
  mix_t center_q;
  prod_t prod[Hb1Half];
  prod_t center_prod_q;
  sum_t sum_q[3];
  acc_t acc_q;
  logic signed [ShiftedW-1:0] shifted;
  out_t result_q;
  out_t real_q;

  // The delay line is not cleared on a restart. Until every tap holds a sample from after the
  // restart, the run counters of iw_ddc mark the carrier's outputs invalid and zero.
  always_ff @(posedge clk_i) begin
    line_q[0] <= mix_i;
    for (int k = 1; k < LineLen; k++) begin
      line_q[k] <= line_q[k-1];
    end
  end

  // copies of first_i, one per operand, that toggle on their own so that
  // synthesis keeps them apart and the select fanout stays at one word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_re_q <= {Hb1Taps{FirstAtReset}};
    end else begin
      select_re_q <= ~select_re_q;
    end
  end

  // the imaginary part comes one clock later, so it is read one tap further on
  always_comb begin
    for (int k = 0; k < Hb1Taps; k++) begin
      operand[k] = select_re_q[k] ? line_q[k].re : line_q[k+1].im;
    end
  end

  // symmetric pre-add
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Hb1Half; k++) begin
      pre_q[k] <= pre_t'(operand[2*k]) + pre_t'(operand[Hb1Taps-1-2*k]);
    end
    center_q <= operand[Center];
  end

  // Constant multiply in signed digits, the positive digits added first, so that a negative
  // coefficient costs no extra negation. Each product register holds only the bits of its own
  // coefficient.
  function automatic prod_t times(pre_t value, logic [31:0] plus, logic [31:0] minus);
    prod_t product = '0;
    for (int b = 0; b <= DigitW; b++) begin
      if (plus[b]) begin
        product = product + (prod_t'(value) <<< b);
      end
    end
    for (int b = 0; b <= DigitW; b++) begin
      if (minus[b]) begin
        product = product - (prod_t'(value) <<< b);
      end
    end
    return product;
  endfunction

  for (genvar k = 0; k < Hb1Half; k++) begin : g_side
    localparam int Coef = Hb1Side[k];
    localparam int unsigned W = PreW + $clog2((Coef < 0 ? -Coef : Coef) + 1);
    localparam logic [31:0] Plus = signed_digits(Coef < 0 ? -Coef : Coef, Coef < 0);
    localparam logic [31:0] Minus = signed_digits(Coef < 0 ? -Coef : Coef, Coef >= 0);

    logic signed [W-1:0] prod_q;

    always_ff @(posedge clk_i) begin
      prod_q <= W'(times(pre_q[k], Plus, Minus));
    end

    assign prod[k] = prod_t'(prod_q);
  end

  always_ff @(posedge clk_i) begin
    center_prod_q <= prod_t'(center_q) * prod_t'(Hb1Center);
  end

  // adder tree with rounding
  always_ff @(posedge clk_i) begin
    sum_q[0] <= sum_t'(prod[0]) + sum_t'(prod[1]);
    sum_q[1] <= sum_t'(prod[2]) + sum_t'(prod[3]);
    sum_q[2] <= sum_t'(center_prod_q) + sum_t'(1 << (Shift - 1));
  end

  always_ff @(posedge clk_i) begin
    acc_q <= acc_t'(sum_q[0]) + acc_t'(sum_q[1]) + acc_t'(sum_q[2]);
  end

  // shift and saturate
  assign shifted = ShiftedW'(acc_q >>> Shift);

  always_ff @(posedge clk_i) begin
    if (shifted > ShiftedW'(out_t'({1'b0, {(Hb1W - 1) {1'b1}}}))) begin
      result_q <= {1'b0, {(Hb1W - 1) {1'b1}}};
    end else if (shifted < ShiftedW'(out_t'({1'b1, {(Hb1W - 1) {1'b0}}}))) begin
      result_q <= {1'b1, {(Hb1W - 1) {1'b0}}};
    end else begin
      result_q <= out_t'(shifted);
    end
  end

  // the result stage is five clocks behind the operand select, so it holds the
  // real part while first_i is low and the imaginary part while it is high
  always_ff @(posedge clk_i) begin
    if (!first_i) begin
      real_q <= result_q;
    end
  end

  assign valid_o   = first_i;
  assign data_o.re = real_q;
  assign data_o.im = result_q;

  `IW_ASSERT_KNOWN(FirstKnown, first_i)
  `IW_ASSERT(SelectMatchesFirst, select_re_q == {Hb1Taps{first_i}})

endmodule
