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
  localparam int unsigned DigitW = Hb2CoefFrac + 2;
  localparam int unsigned Shift = Hb2CoefFrac + Hb1FracBits;
  localparam int unsigned Depth = Hb2Depth - 1;

  // Every word is as wide as its exact value needs. Each coefficient is below 2^Hb2CoefFrac in
  // magnitude, and every adder level adds one bit.
  localparam int unsigned ProdW = PreW + Hb2CoefFrac;
  localparam int unsigned Sum6W = ProdW + 1;
  localparam int unsigned Sum3W = Sum6W + 1;
  localparam int unsigned Sum2W = Sum3W + 1;
  localparam int unsigned AccW = Sum2W + 1;
  localparam int unsigned ShiftedW = AccW - Shift;

  // shared lines, one entry per clock for the four carriers in turn
  localparam int unsigned EvenLineLen = NumCarriers * (EvenLen - 1);
  localparam int unsigned OddLineLen = NumCarriers * OddLen - 2;

  typedef logic signed [Hb1W-1:0] word_t;
  typedef logic signed [PreW-1:0] pre_t;
  typedef logic signed [ProdW-1:0] prod_t;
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
    logic signed [Sum6W-1:0] re;
    logic signed [Sum6W-1:0] im;
  } sum6_cplx_t;

  typedef struct packed {
    logic signed [Sum3W-1:0] re;
    logic signed [Sum3W-1:0] im;
  } sum3_cplx_t;

  typedef struct packed {
    logic signed [Sum2W-1:0] re;
    logic signed [Sum2W-1:0] im;
  } sum2_cplx_t;

  typedef struct packed {
    logic signed [AccW-1:0] re;
    logic signed [AccW-1:0] im;
  } acc_cplx_t;

  carrier_t even_carrier;
  carrier_t odd_carrier;
  hb1_cplx_t even_in;
  hb1_cplx_t odd_in;
  hb1_cplx_t [EvenLineLen-1:0] even_q;
  hb1_cplx_t [OddLineLen-1:0] odd_q;
  hb1_cplx_t tap[EvenLen];
  hb1_cplx_t center;

  pre_cplx_t pre_q[Hb2Half];
  hb1_cplx_t center_q;
  prod_cplx_t prod[Products];
  sum6_cplx_t sum6_q[6];
  sum3_cplx_t sum3_q[3];
  sum2_cplx_t sum2_q[2];
  acc_cplx_t acc_q;
  carrier_t carrier_q[Depth];

  // carrier c delivers its even sample while carrier c + 2 delivers its odd one,
  // timed so that the result of carrier c leaves in slot c
  assign even_carrier = slot_i + carrier_t'(Hb2Depth);
  assign odd_carrier  = even_carrier + carrier_t'(2);
  assign even_in      = data_i[even_carrier];
  assign odd_in       = data_i[odd_carrier];

  // Both lines shift every clock and hold the carriers interleaved, so the k-th older even sample
  // of the carrier in turn sits 4k - 1 entries down the even line and its centre sample at the
  // end of the odd line. A restart does not clear them. Until every sample of the taps is from
  // after the restart the run counters mark the carrier's outputs invalid and zero. The lines are
  // packed, because synthesis took the unpacked even line for a RAM of 128 words.
  always_ff @(posedge clk_i) begin
    even_q <= {even_q[EvenLineLen-2:0], even_in};
    odd_q  <= {odd_q[OddLineLen-2:0], odd_in};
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

  for (genvar k = 0; k < Hb2Half; k++) begin : g_side
    localparam int Coef = Hb2Side[k];
    localparam int unsigned W = PreW + $clog2((Coef < 0 ? -Coef : Coef) + 1);
    localparam logic [31:0] Plus = signed_digits(Coef < 0 ? -Coef : Coef, Coef < 0);
    localparam logic [31:0] Minus = signed_digits(Coef < 0 ? -Coef : Coef, Coef >= 0);

    logic signed [W-1:0] re_q;
    logic signed [W-1:0] im_q;

    always_ff @(posedge clk_i) begin
      re_q <= W'(times(pre_q[k].re, Plus, Minus));
      im_q <= W'(times(pre_q[k].im, Plus, Minus));
    end

    assign prod[k].re = prod_t'(re_q);
    assign prod[k].im = prod_t'(im_q);
  end

  localparam int unsigned CenterW = Hb1W + $clog2((Hb2Center < 0 ? -Hb2Center : Hb2Center) + 1);
  localparam logic [31:0] CenterPlus = signed_digits(
      Hb2Center < 0 ? -Hb2Center : Hb2Center, Hb2Center < 0
  );
  localparam logic [31:0] CenterMinus = signed_digits(
      Hb2Center < 0 ? -Hb2Center : Hb2Center, Hb2Center >= 0
  );

  logic signed [CenterW-1:0] center_re_q;
  logic signed [CenterW-1:0] center_im_q;

  always_ff @(posedge clk_i) begin
    center_re_q <= CenterW'(times(pre_t'(center_q.re), CenterPlus, CenterMinus));
    center_im_q <= CenterW'(times(pre_t'(center_q.im), CenterPlus, CenterMinus));
  end

  assign prod[Hb2Half].re = prod_t'(center_re_q);
  assign prod[Hb2Half].im = prod_t'(center_im_q);

  // adder tree, twelve to one, with rounding
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 6; k++) begin
      sum6_q[k].re <= Sum6W'(prod[2*k].re) + Sum6W'(prod[2*k+1].re);
      sum6_q[k].im <= Sum6W'(prod[2*k].im) + Sum6W'(prod[2*k+1].im);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 3; k++) begin
      sum3_q[k].re <= Sum3W'(sum6_q[2*k].re) + Sum3W'(sum6_q[2*k+1].re);
      sum3_q[k].im <= Sum3W'(sum6_q[2*k].im) + Sum3W'(sum6_q[2*k+1].im);
    end
  end

  always_ff @(posedge clk_i) begin
    sum2_q[0].re <= Sum2W'(sum3_q[0].re) + Sum2W'(sum3_q[1].re);
    sum2_q[0].im <= Sum2W'(sum3_q[0].im) + Sum2W'(sum3_q[1].im);
    sum2_q[1].re <= Sum2W'(sum3_q[2].re) + Sum2W'(1 << (Shift - 1));
    sum2_q[1].im <= Sum2W'(sum3_q[2].im) + Sum2W'(1 << (Shift - 1));
  end

  always_ff @(posedge clk_i) begin
    acc_q.re <= AccW'(sum2_q[0].re) + AccW'(sum2_q[1].re);
    acc_q.im <= AccW'(sum2_q[0].im) + AccW'(sum2_q[1].im);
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
  function automatic sample_t saturate(logic signed [AccW-1:0] value);
    shifted_t shifted;
    sample_t  result;
    shifted = shifted_t'(value >>> Shift);
    if (shifted > shifted_t'(sample_t'({1'b0, {(SampleW - 1) {1'b1}}}))) begin
      result = {1'b0, {(SampleW - 1) {1'b1}}};
    end else if (shifted < shifted_t'(sample_t'({1'b1, {(SampleW - 1) {1'b0}}}))) begin
      result = {1'b1, {(SampleW - 1) {1'b0}}};
    end else begin
      result = sample_t'(shifted);
    end
    return result;
  endfunction

  assign data_o.re = saturate(acc_q.re);
  assign data_o.im = saturate(acc_q.im);
  assign carrier_o = carrier_q[Depth-1];

  `IW_ASSERT(EvenSampleArrives, valid_i[even_carrier])
  `IW_ASSERT(OddSampleArrives, valid_i[odd_carrier])
  `IW_ASSERT(TwoSamplesPerClock, $countones(valid_i) == 2)

endmodule
