module iw_chest_fir
  import iw_pkg::*;
  import iw_chest_tables_pkg::*;
#(
    parameter int unsigned GridW = SampleW + 2
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic        [      1:0] set_i,
    // whole samples added to the centre of the turn back
    input  logic signed [      7:0] correction_i,
    // grid values in increasing g, one per push
    input  logic                    push_i,
    input  logic signed [GridW-1:0] grid_re_i,
    input  logic signed [GridW-1:0] grid_im_i,
    // rows of v = 0, 1, ... while load_i is high, the turn five clocks behind
    input  logic                    load_i,
    input  logic                    turn_i,
    output cplx_t                   h_o
);

  `include "iw_assert.svh"

  localparam int FirTapHigh = int'(FirTaps) + FirTapLow - 1;
  localparam int EdgeLowLast = -FirTapLow - 1;
  localparam int EdgeHighFirst = int'(NumGridPilots) - FirTapHigh;
  localparam int unsigned ProdW = GridW + 16;
  localparam int unsigned SumW = ProdW + 4;
  localparam int unsigned TurnGuard = 2;
  localparam int unsigned FirOutW = SampleW + TurnGuard;
  localparam int unsigned TurnProdW = FirOutW + 16;

  logic signed [GridW-1:0] window_re_q[FirTaps];
  logic signed [GridW-1:0] window_im_q[FirTaps];

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      for (int t = 0; t < FirTaps - 1; t++) begin
        window_re_q[t] <= window_re_q[t+1];
        window_im_q[t] <= window_im_q[t+1];
      end
      window_re_q[FirTaps-1] <= grid_re_i;
      window_im_q[FirTaps-1] <= grid_im_i;
    end
  end

  // coefficient row of the next bin, g0 = floor((v - 1) / 3), d = v - 1 - 3 g0
  logic signed [9:0] fir_g0_q;
  logic [1:0] fir_d_q;
  logic [3:0] fir_edge;
  logic signed [15:0] coef_q[FirTaps];

  always_comb begin
    if (fir_g0_q <= 10'(EdgeLowLast)) begin
      fir_edge = 4'(fir_g0_q + 10'sd2);
    end else if (fir_g0_q >= 10'(EdgeHighFirst)) begin
      fir_edge = 4'(fir_g0_q - 10'(EdgeHighFirst - EdgeLowLast - 3));
    end else begin
      fir_edge = 4'd0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fir_g0_q <= '0;
      fir_d_q  <= '0;
    end else if (!load_i) begin
      fir_g0_q <= -10'sd1;
      fir_d_q  <= 2'd2;
    end else if (fir_d_q == 2'd2) begin
      fir_d_q  <= 2'd0;
      fir_g0_q <= fir_g0_q + 1'b1;
    end else begin
      fir_d_q <= fir_d_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < FirTaps; t++) begin
      coef_q[t] <= FirCoef[set_i][fir_edge][fir_d_q][t];
    end
  end

  // fir: products, three adder levels, then rounded to two guard bits for the turn
  logic signed [ProdW-1:0] prod_re_q[FirTaps], prod_im_q[FirTaps];
  logic signed [SumW-1:0] pair_re_q[6], pair_im_q[6];
  logic signed [SumW-1:0] quad_re_q[3], quad_im_q[3];
  logic signed [SumW-1:0] half_re_q[2], half_im_q[2];
  logic signed [SumW-1:0] total_re, total_im;
  logic signed [FirOutW-1:0] fir_re_q, fir_im_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < FirTaps; t++) begin
      prod_re_q[t] <= ProdW'(window_re_q[t]) * ProdW'(coef_q[t]);
      prod_im_q[t] <= ProdW'(window_im_q[t]) * ProdW'(coef_q[t]);
    end
    for (int p = 0; p < 6; p++) begin
      pair_re_q[p] <= SumW'(prod_re_q[2*p]) + SumW'(prod_re_q[2*p+1]);
      pair_im_q[p] <= SumW'(prod_im_q[2*p]) + SumW'(prod_im_q[2*p+1]);
    end
    for (int p = 0; p < 3; p++) begin
      quad_re_q[p] <= pair_re_q[2*p] + pair_re_q[2*p+1];
      quad_im_q[p] <= pair_im_q[2*p] + pair_im_q[2*p+1];
    end
    half_re_q[0] <= quad_re_q[0] + quad_re_q[1];
    half_im_q[0] <= quad_im_q[0] + quad_im_q[1];
    half_re_q[1] <= quad_re_q[2];
    half_im_q[1] <= quad_im_q[2];
    fir_re_q <= saturate_fir(total_re >>> (CoefFrac - TurnGuard));
    fir_im_q <= saturate_fir(total_im >>> (CoefFrac - TurnGuard));
  end

  assign total_re = half_re_q[0] + half_re_q[1] + SumW'(1 << (CoefFrac - TurnGuard - 1));
  assign total_im = half_im_q[0] + half_im_q[1] + SumW'(1 << (CoefFrac - TurnGuard - 1));

  function automatic logic signed [FirOutW-1:0] saturate_fir(logic signed [SumW-1:0] value);
    if (value > SumW'(2 ** (FirOutW - 1) - 1)) begin
      return FirOutW'(2 ** (FirOutW - 1) - 1);
    end else if (value < -SumW'(2 ** (FirOutW - 1))) begin
      return FirOutW'(-(2 ** (FirOutW - 1)));
    end
    return FirOutW'(value);
  endfunction

  // turn back by the set's centre and the correction, index (centre + correction) k mod 1,024
  // from k = -384. The table holds steps of 1/256 turn, and the two low index bits select a
  // fine step of 1/1,024 turn that multiplies the table value one clock later.
  localparam int unsigned FineProdW = 32;
  localparam logic signed [15:0] FineRe[4] = '{16'sd16384, 16'sd16384, 16'sd16383, 16'sd16381};
  localparam logic signed [15:0] FineIm[4] = '{16'sd0, -16'sd101, -16'sd201, -16'sd302};

  logic [9:0] turn_step;
  logic [9:0] turn_start;
  logic [9:0] turn_index_q;
  logic [9:0] turn_ahead;
  logic [1:0] coarse_fine_q;
  logic signed [15:0] coarse_re_q, coarse_im_q;
  logic signed [FineProdW-1:0] fine_re, fine_im;
  logic signed [15:0] turn_re_q, turn_im_q;
  logic signed [TurnProdW-1:0] turn_rr_q, turn_ii_q, turn_ri_q, turn_ir_q;
  logic signed [TurnProdW:0] turned_re, turned_im;

  // -384 i mod 1,024 is 128 (5 i mod 8)
  assign turn_step  = 10'({FirCentre[set_i], 2'b00}) + 10'(correction_i);
  assign turn_start = {3'(turn_step * 10'd5), 7'd0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_index_q <= '0;
    end else if (!turn_i) begin
      turn_index_q <= turn_start;
    end else begin
      turn_index_q <= turn_index_q + turn_step;
    end
  end

  // the table is read one bin ahead, so the fine step keeps the turn's timing
  assign turn_ahead = turn_i ? turn_index_q + turn_step : turn_index_q;
  assign fine_re = FineProdW'(coarse_re_q) * FineProdW'(FineRe[coarse_fine_q]) -
                   FineProdW'(coarse_im_q) * FineProdW'(FineIm[coarse_fine_q]) +
                   FineProdW'(1 << (TurnFrac - 1));
  assign fine_im = FineProdW'(coarse_re_q) * FineProdW'(FineIm[coarse_fine_q]) +
                   FineProdW'(coarse_im_q) * FineProdW'(FineRe[coarse_fine_q]) +
                   FineProdW'(1 << (TurnFrac - 1));

  always_ff @(posedge clk_i) begin
    coarse_re_q <= TurnRe[turn_ahead[9:2]];
    coarse_im_q <= TurnIm[turn_ahead[9:2]];
    coarse_fine_q <= turn_ahead[1:0];
    turn_re_q <= 16'(fine_re >>> TurnFrac);
    turn_im_q <= 16'(fine_im >>> TurnFrac);
    turn_rr_q <= TurnProdW'(fir_re_q) * TurnProdW'(turn_re_q);
    turn_ii_q <= TurnProdW'(fir_im_q) * TurnProdW'(turn_im_q);
    turn_ri_q <= TurnProdW'(fir_re_q) * TurnProdW'(turn_im_q);
    turn_ir_q <= TurnProdW'(fir_im_q) * TurnProdW'(turn_re_q);
  end

  assign turned_re = ((TurnProdW + 1)'(turn_rr_q) - (TurnProdW + 1)'(turn_ii_q) +
                      (TurnProdW + 1)'(1 << (TurnFrac + TurnGuard - 1))) >>> (TurnFrac + TurnGuard);
  assign turned_im = ((TurnProdW + 1)'(turn_ri_q) + (TurnProdW + 1)'(turn_ir_q) +
                      (TurnProdW + 1)'(1 << (TurnFrac + TurnGuard - 1))) >>> (TurnFrac + TurnGuard);

  function automatic logic signed [SampleW-1:0] saturate(logic signed [TurnProdW:0] value);
    if (value > (TurnProdW + 1)'(2 ** (SampleW - 1) - 1)) begin
      return SampleW'(2 ** (SampleW - 1) - 1);
    end else if (value < -(TurnProdW + 1)'(2 ** (SampleW - 1))) begin
      return SampleW'(-(2 ** (SampleW - 1)));
    end
    return SampleW'(value);
  endfunction

  assign h_o.re = saturate(turned_re);
  assign h_o.im = saturate(turned_im);

  `IW_ASSERT(turn_lag_a, $past(turn_i) || !turn_i || ($past(load_i, 5) && !$past(load_i, 6)))

endmodule
