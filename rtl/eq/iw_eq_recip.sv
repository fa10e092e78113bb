module iw_eq_recip
  import iw_eq_recip_pkg::*;
(
    input  logic              clk_i,
    input  logic [RecipW-1:0] mant_i,
    output logic [RecipW-1:0] recip_o
);

  localparam int unsigned ProdW = 2 * RecipW + 1;
  localparam int unsigned ErrW = RecipW + 1;
  localparam logic [ErrW-1:0] Two = ErrW'(1) << (RecipFracW + 1);

  logic [RecipW-1:0] mant_q[4];
  logic [RecipW-1:0] r0_q[3];
  logic [ErrW-1:0] t0_q;
  logic [ErrW-1:0] e0_q;
  logic [RecipW-1:0] r1_q[3];
  logic [ErrW-1:0] t1_q;
  logic [ErrW-1:0] e1_q;
  logic [RecipW-1:0] r2_q;
  logic [ProdW-1:0] t0_prod;
  logic [ProdW-1:0] r1_prod;
  logic [ProdW-1:0] t1_prod;
  logic [ProdW-1:0] r2_prod;

  // seed from the six bits below the leading one
  always_ff @(posedge clk_i) begin
    mant_q[0] <= mant_i;
    r0_q[0]   <= Seed[mant_i[RecipW-2-:SeedBits]];
  end

  // first step, r1 = r0 (2 - m r0)
  assign t0_prod = ProdW'(mant_q[0]) * ProdW'(r0_q[0]);
  assign r1_prod = ProdW'(r0_q[2]) * ProdW'(e0_q);

  always_ff @(posedge clk_i) begin
    mant_q[1] <= mant_q[0];
    r0_q[1] <= r0_q[0];
    t0_q <= ErrW'(t0_prod >> RecipFracW);

    mant_q[2] <= mant_q[1];
    r0_q[2] <= r0_q[1];
    e0_q <= Two - t0_q;

    mant_q[3] <= mant_q[2];
    r1_q[0] <= RecipW'(r1_prod >> RecipFracW);
  end

  // second step
  assign t1_prod = ProdW'(mant_q[3]) * ProdW'(r1_q[0]);
  assign r2_prod = ProdW'(r1_q[2]) * ProdW'(e1_q);

  always_ff @(posedge clk_i) begin
    r1_q[1] <= r1_q[0];
    t1_q <= ErrW'(t1_prod >> RecipFracW);

    r1_q[2] <= r1_q[1];
    e1_q <= Two - t1_q;

    r2_q <= RecipW'(r2_prod >> RecipFracW);
  end

  assign recip_o = r2_q;

endmodule
