module iw_fft_twiddle
  import iw_fft_twiddle_pkg::*;
#(
    parameter  int unsigned Index = 0,
    parameter  int unsigned DataW = 18,
    localparam int unsigned Log2N = 10,
    localparam int unsigned LogM  = Log2N - 2 * Index,
    localparam int unsigned ProdW = DataW + TwiddleW,
    localparam int unsigned SumW  = ProdW + 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic                    first_i,
    input  logic signed [DataW-1:0] re_i,
    input  logic signed [DataW-1:0] im_i,
    output logic                    valid_o,
    output logic                    first_o,
    output logic signed [DataW-1:0] re_o,
    output logic signed [DataW-1:0] im_o
);

  `include "iw_assert.svh"

  localparam int unsigned Frac = TwiddleW - 2;
  localparam int unsigned ShiftW = SumW - Frac;
  localparam logic signed [ShiftW-1:0] ShiftMax = ShiftW'((1 << (DataW - 1)) - 1);
  localparam logic signed [ShiftW-1:0] ShiftMin = -ShiftW'(1 << (DataW - 1));

  // position in the symbol
  logic [Log2N-1:0] pos_next_q;
  logic [Log2N-1:0] pos;
  logic [ LogM-1:0] rom_index;

  assign pos = (valid_i && first_i) ? '0 : pos_next_q;
  assign rom_index = pos[LogM-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_next_q <= '0;
    end else begin
      pos_next_q <= pos + 1'b1;
    end
  end

  // twiddle rom
  logic [2*TwiddleW-1:0] rom_word;

  if (Index == 0) begin : g_rom0
    assign rom_word = Twiddle0[rom_index];
  end else if (Index == 1) begin : g_rom1
    assign rom_word = Twiddle1[rom_index];
  end else if (Index == 2) begin : g_rom2
    assign rom_word = Twiddle2[rom_index];
  end else begin : g_rom3
    assign rom_word = Twiddle3[rom_index];
  end

  // operands, products, sums, rounding
  logic [3:0] valid_q;
  logic [3:0] first_q;
  logic signed [DataW-1:0] x_re_q;
  logic signed [DataW-1:0] x_im_q;
  logic signed [TwiddleW-1:0] w_re_q;
  logic signed [TwiddleW-1:0] w_im_q;
  logic signed [ProdW-1:0] rr_q;
  logic signed [ProdW-1:0] ii_q;
  logic signed [ProdW-1:0] ri_q;
  logic signed [ProdW-1:0] ir_q;
  logic signed [SumW-1:0] sum_re_q;
  logic signed [SumW-1:0] sum_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], valid_i};
      first_q <= {first_q[2:0], first_i};
    end
  end

  always_ff @(posedge clk_i) begin
    x_re_q   <= re_i;
    x_im_q   <= im_i;
    w_re_q   <= rom_word[2*TwiddleW-1:TwiddleW];
    w_im_q   <= rom_word[TwiddleW-1:0];
    rr_q     <= ProdW'(x_re_q) * ProdW'(w_re_q);
    ii_q     <= ProdW'(x_im_q) * ProdW'(w_im_q);
    ri_q     <= ProdW'(x_re_q) * ProdW'(w_im_q);
    ir_q     <= ProdW'(x_im_q) * ProdW'(w_re_q);
    sum_re_q <= SumW'(rr_q) - SumW'(ii_q);
    sum_im_q <= SumW'(ri_q) + SumW'(ir_q);
  end

  function automatic logic signed [DataW-1:0] round_clip(input logic signed [SumW-1:0] value);
    logic signed [  SumW-1:0] biased;
    logic signed [ShiftW-1:0] shifted;
    biased  = value + SumW'(1 << (Frac - 1));
    shifted = biased[SumW-1:Frac];
    if (shifted > ShiftMax) begin
      return ShiftMax[DataW-1:0];
    end else if (shifted < ShiftMin) begin
      return ShiftMin[DataW-1:0];
    end
    return shifted[DataW-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    re_o <= round_clip(sum_re_q);
    im_o <= round_clip(sum_im_q);
  end

  assign valid_o = valid_q[3];
  assign first_o = first_q[3];

endmodule
