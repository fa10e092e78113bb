module iw_ddc_hb2
  import iw_pkg::*;
  import iw_ddc_coef_pkg::*;
  import iw_ddc_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  carrier_t                    slot_i,
    input  logic      [NumCarriers-1:0] valid_i,
    input  hb1_cplx_t [NumCarriers-1:0] data_i,
    output carrier_t                    carrier_o,
    output cplx_t                       data_o
);

  `include "iw_assert.svh"

  // even-phase taps are the new sample and EvenLen - 1 stored ones
  localparam int unsigned EvenLen = 2 * Hb2Half;
  localparam int unsigned OddLen = Hb2Half;
  localparam int unsigned Products = Hb2Half + 1;
  localparam int unsigned PreW = Hb1W + 1;
  localparam int unsigned CoefW = Hb2CoefFrac + 2;
  localparam int unsigned ProdW = PreW + CoefW;
  localparam int unsigned AccW = ProdW + 4;
  localparam int unsigned Shift = Hb2CoefFrac + Hb1FracBits;
  localparam int unsigned ShiftedW = AccW - Shift;
  localparam int unsigned Depth = Hb2Depth - 1;

  // shared lines, one entry per clock for the four carriers in turn
  localparam int unsigned EvenLineLen = NumCarriers * (EvenLen - 1);
  localparam int unsigned OddLineLen = NumCarriers * OddLen - 2;

  typedef logic signed [Hb1W-1:0] word_t;
  typedef logic signed [PreW-1:0] pre_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic signed [ShiftedW-1:0] shifted_t;
  typedef logic signed [SampleW-1:0] sample_t;

  typedef struct packed {
    pre_t re;
    pre_t im;
  } pre_cplx_t;

  typedef struct packed {
    prod_t re;
    prod_t im;
  } prod_cplx_t;

  typedef struct packed {
    acc_t re;
    acc_t im;
  } acc_cplx_t;

  carrier_t even_carrier;
  carrier_t odd_carrier;
  hb1_cplx_t even_in;
  hb1_cplx_t odd_in;
  hb1_cplx_t even_q[EvenLineLen];
  hb1_cplx_t odd_q[OddLineLen];
  hb1_cplx_t tap[EvenLen];
  hb1_cplx_t center;

  pre_cplx_t pre_q[Hb2Half];
  hb1_cplx_t center_q;
  prod_cplx_t prod_q[Products];
  acc_cplx_t sum6_q[6];
  acc_cplx_t sum3_q[3];
  acc_cplx_t sum2_q[2];
  acc_cplx_t acc_q;
  carrier_t carrier_q[Depth];

  // coefficient signs
  function automatic int magnitude(int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic logic [Products-1:0] negative_taps();
    logic [Products-1:0] flags;
    for (int k = 0; k < Hb2Half; k++) begin
      flags[k] = Hb2Side[k] < 0;
    end
    flags[Hb2Half] = Hb2Center < 0;
    return flags;
  endfunction

  localparam logic [Products-1:0] Negative = negative_taps();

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

  // carrier c delivers its even sample while carrier c + 2 delivers its odd one,
  // timed so that the result of carrier c leaves in slot c
  assign even_carrier = slot_i + carrier_t'(Hb2Depth);
  assign odd_carrier  = even_carrier + carrier_t'(2);
  assign even_in      = data_i[even_carrier];
  assign odd_in       = data_i[odd_carrier];

  // Both lines shift every clock and hold the carriers interleaved, so the k-th older even sample
  // of the carrier in turn sits 4k - 1 entries down the even line and its centre sample at the
  // end of the odd line. A restart does not clear them. Until every sample of the taps is from
  // after the restart the run counters mark the carrier's outputs invalid and zero.
  always_ff @(posedge clk_i) begin
    even_q[0] <= even_in;
    for (int k = 1; k < EvenLineLen; k++) begin
      even_q[k] <= even_q[k-1];
    end
    odd_q[0] <= odd_in;
    for (int k = 1; k < OddLineLen; k++) begin
      odd_q[k] <= odd_q[k-1];
    end
  end

  // taps of the carrier in turn
  always_comb begin
    tap[0] = even_in;
    for (int k = 1; k < EvenLen; k++) begin
      tap[k] = even_q[NumCarriers*k-1];
    end
    center = odd_q[OddLineLen-1];
  end

  // symmetric pre-add
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Hb2Half; k++) begin
      pre_q[k].re <= pre_t'(tap[k].re) + pre_t'(tap[EvenLen-1-k].re);
      pre_q[k].im <= pre_t'(tap[k].im) + pre_t'(tap[EvenLen-1-k].im);
    end
    center_q <= center;
  end

  // constant multiply by the magnitude, because a negative constant
  // sign-extended to the product width adds a partial product for nearly
  // every bit. the sign is applied in the first adder stage. the constant is
  // taken in signed digits, which saves a fifth of the partial products.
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

  typedef logic [Products-1:0][31:0] digits_t;

  function automatic digits_t digit_table(bit negative);
    digits_t table_value;
    for (int k = 0; k < Hb2Half; k++) begin
      table_value[k] = signed_digits(magnitude(Hb2Side[k]), negative);
    end
    table_value[Hb2Half] = signed_digits(magnitude(Hb2Center), negative);
    return table_value;
  endfunction

  localparam digits_t Plus = digit_table(1'b0);
  localparam digits_t Minus = digit_table(1'b1);

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Hb2Half; k++) begin
      prod_q[k].re <= times(pre_q[k].re, Plus[k], Minus[k]);
      prod_q[k].im <= times(pre_q[k].im, Plus[k], Minus[k]);
    end
    prod_q[Hb2Half].re <= times(pre_t'(center_q.re), Plus[Hb2Half], Minus[Hb2Half]);
    prod_q[Hb2Half].im <= times(pre_t'(center_q.im), Plus[Hb2Half], Minus[Hb2Half]);
  end

  // adder tree, twelve to one, with rounding
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 6; k++) begin
      sum6_q[k].re <= signed_pair(prod_q[2*k].re, prod_q[2*k+1].re, Negative[2*k], Negative[2*k+1]);
      sum6_q[k].im <= signed_pair(prod_q[2*k].im, prod_q[2*k+1].im, Negative[2*k], Negative[2*k+1]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 3; k++) begin
      sum3_q[k].re <= sum6_q[2*k].re + sum6_q[2*k+1].re;
      sum3_q[k].im <= sum6_q[2*k].im + sum6_q[2*k+1].im;
    end
  end

  always_ff @(posedge clk_i) begin
    sum2_q[0].re <= sum3_q[0].re + sum3_q[1].re;
    sum2_q[0].im <= sum3_q[0].im + sum3_q[1].im;
    sum2_q[1].re <= sum3_q[2].re + acc_t'(1 << (Shift - 1));
    sum2_q[1].im <= sum3_q[2].im + acc_t'(1 << (Shift - 1));
  end

  always_ff @(posedge clk_i) begin
    acc_q.re <= sum2_q[0].re + sum2_q[1].re;
    acc_q.im <= sum2_q[0].im + sum2_q[1].im;
  end

  // carrier alongside the pipeline, reset as if the slot counter had run before reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < Depth; k++) begin
        carrier_q[k] <= carrier_t'(Hb2Depth - 1 - k);
      end
    end else begin
      carrier_q[0] <= even_carrier;
      for (int k = 1; k < Depth; k++) begin
        carrier_q[k] <= carrier_q[k-1];
      end
    end
  end

  // shift and saturate
  function automatic sample_t saturate(acc_t value);
    shifted_t shifted;
    shifted = shifted_t'(value >>> Shift);
    if (shifted > shifted_t'(sample_t'({1'b0, {(SampleW - 1) {1'b1}}}))) begin
      return {1'b0, {(SampleW - 1) {1'b1}}};
    end else if (shifted < shifted_t'(sample_t'({1'b1, {(SampleW - 1) {1'b0}}}))) begin
      return {1'b1, {(SampleW - 1) {1'b0}}};
    end
    return sample_t'(shifted);
  endfunction

  assign data_o.re = saturate(acc_q.re);
  assign data_o.im = saturate(acc_q.im);
  assign carrier_o = carrier_q[Depth-1];

  `IW_ASSERT(EvenSampleArrives, valid_i[even_carrier])
  `IW_ASSERT(OddSampleArrives, valid_i[odd_carrier])
  `IW_ASSERT(TwoSamplesPerClock, $countones(valid_i) == 2)

endmodule
