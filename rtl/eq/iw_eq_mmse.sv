module iw_eq_mmse
  import iw_pkg::*;
  import iw_eq_recip_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  cplx_t                    y_i,
    input  cplx_t                    h_i,
    input  logic        [NoiseW-1:0] noise_var_i,
    output logic                     valid_o,
    output logic signed [   EqW-1:0] i_o,
    output logic signed [   EqW-1:0] q_o,
    output logic        [  RelW-1:0] rel_o
);

  `include "iw_assert.svh"

  localparam int unsigned Latency = 14;
  localparam int unsigned ProdW = 2 * SampleW;
  localparam int unsigned PowW = ProdW;
  localparam int unsigned DenW = PowW + 1;
  localparam int unsigned NumW = ProdW + 1;
  localparam int unsigned LzW = 6;
  localparam int unsigned WideW = NumW + DenW + 4;
  localparam int unsigned CutW = RecipFracW;
  localparam int unsigned NsW = RecipW + 1;
  localparam int unsigned OutProdW = NsW + RecipW + 1;
  localparam int unsigned OutFracW = 9;
  localparam int unsigned OutShift = (DenW - 1) + RecipFracW - OutFracW - CutW;
  localparam int unsigned RecipLatency = 7;
  localparam int unsigned NsDelay = RecipLatency;
  localparam int unsigned RelDelay = Latency - 5;
  localparam int unsigned ZeroDelay = Latency - 5;
  localparam int unsigned LogW = 8;
  localparam int signed RelZeroDb = 64;
  localparam logic signed [EqW-1:0] OutMax = {1'b0, {(EqW - 1) {1'b1}}};
  localparam logic signed [EqW-1:0] OutMin = {1'b1, {(EqW - 1) {1'b0}}};

  function automatic logic [LzW-1:0] lzc(input logic [DenW-1:0] x);
    lzc = LzW'(DenW);
    for (int b = 0; b < DenW; b++) begin
      if (x[b]) lzc = LzW'(DenW - 1 - b);
    end
  endfunction

  function automatic logic signed [EqW-1:0] saturate(input logic signed [OutProdW-1:0] x);
    if (x > OutProdW'(OutMax)) return OutMax;
    if (x < OutProdW'(OutMin)) return OutMin;
    return x[EqW-1:0];
  endfunction

  logic [Latency-1:0] valid_q;

  // stage 1, products
  logic signed [ProdW-1:0] yr_hr_q;
  logic signed [ProdW-1:0] yi_hi_q;
  logic signed [ProdW-1:0] yi_hr_q;
  logic signed [ProdW-1:0] yr_hi_q;
  logic signed [ProdW-1:0] hr_hr_q;
  logic signed [ProdW-1:0] hi_hi_q;
  logic [NoiseW-1:0] noise1_q;

  always_ff @(posedge clk_i) begin
    yr_hr_q  <= y_i.re * h_i.re;
    yi_hi_q  <= y_i.im * h_i.im;
    yi_hr_q  <= y_i.im * h_i.re;
    yr_hi_q  <= y_i.re * h_i.im;
    hr_hr_q  <= h_i.re * h_i.re;
    hi_hi_q  <= h_i.im * h_i.im;
    noise1_q <= noise_var_i;
  end

  // stage 2, power and numerator
  logic [PowW-1:0] power2_q;
  logic signed [NumW-1:0] num_re2_q;
  logic signed [NumW-1:0] num_im2_q;
  logic [NoiseW-1:0] noise2_q;

  always_ff @(posedge clk_i) begin
    power2_q  <= PowW'($unsigned(hr_hr_q)) + PowW'($unsigned(hi_hi_q));
    num_re2_q <= NumW'(yr_hr_q) + NumW'(yi_hi_q);
    num_im2_q <= NumW'(yi_hr_q) - NumW'(yr_hi_q);
    noise2_q  <= noise1_q;
  end

  // stage 3, denominator and log exponents
  logic [DenW-1:0] den3_q;
  logic signed [NumW-1:0] num_re3_q;
  logic signed [NumW-1:0] num_im3_q;
  logic [PowW-1:0] power3_q;
  logic [NoiseW-1:0] noise3_q;
  logic [LzW-1:0] power_lz3_q;
  logic [LzW-1:0] noise_lz3_q;

  always_ff @(posedge clk_i) begin
    den3_q <= DenW'(power2_q) + DenW'(noise2_q);
    num_re3_q <= num_re2_q;
    num_im3_q <= num_im2_q;
    power3_q <= power2_q;
    noise3_q <= noise2_q;
    power_lz3_q <= lzc({1'b0, power2_q}) - 1'b1;
    noise_lz3_q <= lzc({1'b0, noise2_q}) - 1'b1;
  end

  // stage 4, normalization count and log mantissas
  logic [DenW-1:0] den4_q;
  logic signed [NumW-1:0] num_re4_q;
  logic signed [NumW-1:0] num_im4_q;
  logic [LzW-1:0] den_lz4_q;
  logic [LogW-1:0] power_log4_q;
  logic [LogW-1:0] noise_log4_q;
  logic power_zero4_q;
  logic noise_zero4_q;
  logic [2:0] power_mant;
  logic [2:0] noise_mant;

  // three bits below the leading one
  assign power_mant = 3'((power3_q << power_lz3_q[4:0]) >> (PowW - 4));
  assign noise_mant = 3'((noise3_q << noise_lz3_q[4:0]) >> (NoiseW - 4));

  always_ff @(posedge clk_i) begin
    den4_q <= den3_q;
    num_re4_q <= num_re3_q;
    num_im4_q <= num_im3_q;
    den_lz4_q <= lzc(den3_q);
    power_log4_q <= {5'(31 - power_lz3_q), power_mant};
    noise_log4_q <= {5'(31 - noise_lz3_q), noise_mant};
    power_zero4_q <= (power3_q == '0);
    noise_zero4_q <= (noise3_q == '0);
  end

  // stage 5, normalized operands and reliability
  logic [RecipW-1:0] mant5_q;
  logic signed [WideW-CutW-1:0] wide_re5_q;
  logic signed [WideW-CutW-1:0] wide_im5_q;
  logic [RelW-1:0] rel5_q;
  logic [RecipW-1:0] den_norm;
  logic signed [WideW-CutW-1:0] wide_re;
  logic signed [WideW-CutW-1:0] wide_im;
  logic signed [LogW+1:0] rel_raw;

  assign den_norm = RecipW'((den4_q << den_lz4_q) >> (DenW - RecipW));
  assign wide_re = (WideW - CutW)'((WideW'(num_re4_q) <<< den_lz4_q) >>> CutW);
  assign wide_im = (WideW - CutW)'((WideW'(num_im4_q) <<< den_lz4_q) >>> CutW);
  assign rel_raw = (LogW + 2)'(RelZeroDb) + $signed(
      {2'b00, power_log4_q}
  ) - $signed(
      {2'b00, noise_log4_q}
  );

  always_ff @(posedge clk_i) begin
    mant5_q <= den_norm;
    wide_re5_q <= wide_re;
    wide_im5_q <= wide_im;
    if (power_zero4_q) begin
      rel5_q <= '0;
    end else if (noise_zero4_q || (rel_raw > 10'sd255)) begin
      rel5_q <= '1;
    end else if (rel_raw < 10'sd1) begin
      rel5_q <= RelW'(1);
    end else begin
      rel5_q <= rel_raw[RelW-1:0];
    end
  end

  // stage 6, numerator cut to the multiplier width
  logic signed [NsW-1:0] ns_re_q[NsDelay];
  logic signed [NsW-1:0] ns_im_q[NsDelay];

  function automatic logic signed [NsW-1:0] clamp(input logic signed [WideW-CutW-1:0] x);
    if (x > $signed((WideW - CutW)'({1'b0, {(NsW - 1) {1'b1}}}))) return {1'b0, {(NsW - 1) {1'b1}}};
    if (x < $signed((WideW - CutW)'($signed({1'b1, {(NsW - 1) {1'b0}}})))) begin
      return {1'b1, {(NsW - 1) {1'b0}}};
    end
    return x[NsW-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    ns_re_q[0] <= clamp(wide_re5_q);
    ns_im_q[0] <= clamp(wide_im5_q);
    for (int k = 1; k < NsDelay; k++) begin
      ns_re_q[k] <= ns_re_q[k-1];
      ns_im_q[k] <= ns_im_q[k-1];
    end
  end

  // stages 6 to 12, reciprocal
  logic [RecipW-1:0] recip;

  iw_eq_recip u_recip (
      .clk_i  (clk_i),
      .mant_i (mant5_q),
      .recip_o(recip)
  );

  // stage 13, quotient
  logic signed [OutProdW-1:0] out_re13_q;
  logic signed [OutProdW-1:0] out_im13_q;

  always_ff @(posedge clk_i) begin
    out_re13_q <= OutProdW'(ns_re_q[NsDelay-1]) * $signed({1'b0, recip});
    out_im13_q <= OutProdW'(ns_im_q[NsDelay-1]) * $signed({1'b0, recip});
  end

  // stage 14, round and saturate
  logic signed [OutProdW-1:0] round_re;
  logic signed [OutProdW-1:0] round_im;
  logic signed [EqW-1:0] i_q;
  logic signed [EqW-1:0] q_q;
  logic [RelW-1:0] rel_q[RelDelay];
  logic [ZeroDelay-1:0] den_zero_q;

  assign round_re = (out_re13_q + (OutProdW'(1) <<< (OutShift - 1))) >>> OutShift;
  assign round_im = (out_im13_q + (OutProdW'(1) <<< (OutShift - 1))) >>> OutShift;

  always_ff @(posedge clk_i) begin
    if (den_zero_q[ZeroDelay-1]) begin
      i_q <= '0;
      q_q <= '0;
    end else begin
      i_q <= saturate(round_re);
      q_q <= saturate(round_im);
    end
    rel_q[0] <= rel5_q;
    for (int k = 1; k < RelDelay; k++) begin
      rel_q[k] <= rel_q[k-1];
    end
    den_zero_q <= {den_zero_q[ZeroDelay-2:0], den4_q == '0};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign i_o = i_q;
  assign q_o = q_q;
  assign rel_o = rel_q[RelDelay-1];

endmodule
