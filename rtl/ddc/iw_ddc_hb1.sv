module iw_ddc_hb1
  import iw_pkg::*;
  import iw_ddc_coef_pkg::*;
  import iw_ddc_pkg::*;
#(
    parameter bit FirstAtReset = 1'b1
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      restart_i,
    input  logic      first_i,
    input  mix_cplx_t mix_i,
    output logic      valid_o,
    output hb1_cplx_t data_o
);

  `include "iw_assert.svh"

  localparam int unsigned LineLen = Hb1Taps + 1;
  localparam int unsigned Center = Hb1Taps / 2;
  localparam int unsigned PreW = MixW + 1;
  localparam int unsigned CoefW = Hb1CoefFrac + 2;
  localparam int unsigned ProdW = PreW + CoefW;
  localparam int unsigned AccW = ProdW + 3;
  localparam int unsigned Shift = Hb1CoefFrac + GuardBits - Hb1FracBits;
  localparam int unsigned ShiftedW = AccW - Shift;

  typedef logic signed [MixW-1:0] mix_t;
  typedef logic signed [PreW-1:0] pre_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic signed [Hb1W-1:0] out_t;

  logic [Hb1Taps-1:0] select_re_q;
  mix_cplx_t line_q[LineLen];

  // coefficient signs
  function automatic int magnitude(int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic acc_t signed_pair(prod_t first, prod_t second, logic first_negative,
                                       logic second_negative);
    if (first_negative && second_negative) begin
      return -acc_t'(first) - acc_t'(second);
    end else if (first_negative) begin
      return acc_t'(second) - acc_t'(first);
    end else if (second_negative) begin
      return acc_t'(first) - acc_t'(second);
    end
    return acc_t'(first) + acc_t'(second);
  endfunction

  mix_t operand[Hb1Taps];

  pre_t pre_q[Hb1Half];
  mix_t center_q;
  prod_t prod_q[Hb1Half];
  prod_t center_prod_q;
  acc_t sum_q[3];
  acc_t acc_q;
  logic signed [ShiftedW-1:0] shifted;
  out_t result_q;
  out_t real_q;

  // delay line
  always_ff @(posedge clk_i) begin
    if (restart_i) begin
      for (int k = 0; k < LineLen; k++) begin
        line_q[k] <= '0;
      end
    end else begin
      line_q[0] <= mix_i;
      for (int k = 1; k < LineLen; k++) begin
        line_q[k] <= line_q[k-1];
      end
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

  // constant multiply by the magnitude, because a negative constant
  // sign-extended to the product width adds a partial product for nearly
  // every bit. the sign is applied in the first adder stage. the constant is
  // taken in signed digits, which saves partial products.
  function automatic prod_t times(pre_t value, logic [31:0] plus, logic [31:0] minus);
    prod_t product = '0;
    for (int b = 0; b <= CoefW; b++) begin
      if (plus[b]) begin
        product = product + (prod_t'(value) <<< b);
      end else if (minus[b]) begin
        product = product - (prod_t'(value) <<< b);
      end
    end
    return product;
  endfunction

  typedef logic [Hb1Half-1:0][31:0] digits_t;

  function automatic digits_t digit_table(bit negative);
    digits_t table_value;
    for (int k = 0; k < Hb1Half; k++) begin
      table_value[k] = signed_digits(magnitude(Hb1Side[k]), negative);
    end
    return table_value;
  endfunction

  localparam digits_t Plus = digit_table(1'b0);
  localparam digits_t Minus = digit_table(1'b1);

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Hb1Half; k++) begin
      prod_q[k] <= times(pre_q[k], Plus[k], Minus[k]);
    end
    center_prod_q <= prod_t'(center_q) * prod_t'(Hb1Center);
  end

  // adder tree with rounding
  always_ff @(posedge clk_i) begin
    sum_q[0] <= signed_pair(prod_q[0], prod_q[1], Hb1Side[0] < 0, Hb1Side[1] < 0);
    sum_q[1] <= signed_pair(prod_q[2], prod_q[3], Hb1Side[2] < 0, Hb1Side[3] < 0);
    sum_q[2] <= acc_t'(center_prod_q) + acc_t'(1 << (Shift - 1));
  end

  always_ff @(posedge clk_i) begin
    acc_q <= sum_q[0] + sum_q[1] + sum_q[2];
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
