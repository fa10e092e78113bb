module iw_fft_bf #(
    parameter  int unsigned Stage  = 0,
    parameter  int unsigned DataW  = 18,
    parameter  bit          UseRam = 1'b0,
    localparam int unsigned Log2N  = 10,
    localparam int unsigned LogLen = Log2N - 1 - Stage,
    localparam int unsigned Len    = 1 << LogLen,
    localparam int unsigned WideW  = DataW + 1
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

  localparam bit Odd = (Stage % 2) == 1;
  localparam logic signed [WideW-1:0] WideMax = WideW'((1 << (DataW - 1)) - 1);
  localparam logic signed [WideW-1:0] WideMin = -WideW'(1 << (DataW - 1));

  // position of the current input in its symbol
  logic [Log2N-1:0] pos_next_q;
  logic [Log2N-1:0] pos;
  logic second_half;
  logic rotate;

  assign pos = (valid_i && first_i) ? '0 : pos_next_q;
  assign second_half = pos[LogLen];
  if (Odd) begin : g_rotate
    assign rotate = pos[LogLen+1];
  end else begin : g_plain
    assign rotate = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_next_q <= '0;
    end else begin
      pos_next_q <= pos + 1'b1;
    end
  end

  // feedback delay
  logic fb_valid;
  logic fb_first;
  logic signed [WideW-1:0] fb_re;
  logic signed [WideW-1:0] fb_im;
  logic fb_in_valid;
  logic fb_in_first;
  logic signed [WideW-1:0] fb_in_re;
  logic signed [WideW-1:0] fb_in_im;

  iw_fft_delay #(
      .Len   (Len),
      .Width (2 * WideW),
      .UseRam(UseRam)
  ) u_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(fb_in_valid),
      .first_i(fb_in_first),
      .data_i ({fb_in_re, fb_in_im}),
      .valid_o(fb_valid),
      .first_o(fb_first),
      .data_o ({fb_re, fb_im})
  );

  // butterfly, -j folded into the operand choice
  logic signed [DataW-1:0] a_re;
  logic signed [DataW-1:0] a_im;
  logic signed [WideW-1:0] sum_re;
  logic signed [WideW-1:0] sum_im;
  logic signed [WideW-1:0] dif_re;
  logic signed [WideW-1:0] dif_im;

  assign a_re = fb_re[DataW-1:0];
  assign a_im = fb_im[DataW-1:0];

  always_comb begin
    if (rotate) begin
      sum_re = WideW'(a_re) + WideW'(im_i);
      sum_im = WideW'(a_im) - WideW'(re_i);
      dif_re = WideW'(a_re) - WideW'(im_i);
      dif_im = WideW'(a_im) + WideW'(re_i);
    end else begin
      sum_re = WideW'(a_re) + WideW'(re_i);
      sum_im = WideW'(a_im) + WideW'(im_i);
      dif_re = WideW'(a_re) - WideW'(re_i);
      dif_im = WideW'(a_im) - WideW'(im_i);
    end
  end

  assign fb_in_valid = valid_i;
  assign fb_in_first = first_i;
  // Idle clocks write zeros, so that no word from before the first symbol stays in the delay. A
  // gate-level run from unknown state sees such a word through the merged select and difference.
  assign fb_in_re    = !valid_i ? '0 : second_half ? dif_re : WideW'(re_i);
  assign fb_in_im    = !valid_i ? '0 : second_half ? dif_im : WideW'(im_i);

  // output select
  logic mux_valid_q;
  logic mux_first_q;
  logic signed [WideW-1:0] mux_re_q;
  logic signed [WideW-1:0] mux_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mux_valid_q <= 1'b0;
      mux_first_q <= 1'b0;
    end else begin
      mux_valid_q <= fb_valid;
      mux_first_q <= fb_first;
    end
  end

  always_ff @(posedge clk_i) begin
    mux_re_q <= second_half ? sum_re : fb_re;
    mux_im_q <= second_half ? sum_im : fb_im;
  end

  // scale or saturate
  logic signed [DataW-1:0] next_re;
  logic signed [DataW-1:0] next_im;

  function automatic logic signed [WideW-1:0] halve(input logic signed [WideW-1:0] value);
    logic signed [WideW:0] rounded;
    rounded = (WideW + 1)'(value) + 1;
    return rounded[WideW:1];
  endfunction

  function automatic logic signed [DataW-1:0] clip(input logic signed [WideW-1:0] value);
    if (value > WideMax) begin
      return WideMax[DataW-1:0];
    end else if (value < WideMin) begin
      return WideMin[DataW-1:0];
    end
    return value[DataW-1:0];
  endfunction

  if (Odd) begin : g_clip
    assign next_re = clip(mux_re_q);
    assign next_im = clip(mux_im_q);
  end else begin : g_halve
    // the difference can reach +2^(DataW-1) after halving, so it is clipped too
    assign next_re = clip(halve(mux_re_q));
    assign next_im = clip(halve(mux_im_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      first_o <= 1'b0;
    end else begin
      valid_o <= mux_valid_q;
      first_o <= mux_first_q;
    end
  end

  always_ff @(posedge clk_i) begin
    re_o <= next_re;
    im_o <= next_im;
  end

  `IW_ASSERT(symbol_contiguous_a, !(valid_i && !first_i) || $past(valid_i))

endmodule
