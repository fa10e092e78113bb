module iw_fft_pipe
  import iw_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    input  logic  first_i,
    input  cplx_t data_i,
    output logic  valid_o,
    output logic  first_o,
    output cplx_t data_o
);

  `include "iw_assert.svh"

  localparam int unsigned DataW = SampleW + 2;
  localparam int unsigned Stages = FftLog2;
  // feedback delays of 64 and more sit in two-port rams
  localparam int unsigned RamStages = 4;

  logic [Stages:0] valid;
  logic [Stages:0] first;
  logic signed [Stages:0][DataW-1:0] re;
  logic signed [Stages:0][DataW-1:0] im;

  // two fraction bits
  assign valid[0] = valid_i;
  assign first[0] = first_i;
  assign re[0] = {data_i.re, 2'b00};
  assign im[0] = {data_i.im, 2'b00};

  for (genvar s = 0; s < Stages; s++) begin : g_stage
    logic bf_valid;
    logic bf_first;
    logic signed [DataW-1:0] bf_re;
    logic signed [DataW-1:0] bf_im;

    iw_fft_bf #(
        .Stage (s),
        .DataW (DataW),
        .UseRam(s < RamStages)
    ) u_bf (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid[s]),
        .first_i(first[s]),
        .re_i   (re[s]),
        .im_i   (im[s]),
        .valid_o(bf_valid),
        .first_o(bf_first),
        .re_o   (bf_re),
        .im_o   (bf_im)
    );

    if ((s % 2 == 1) && (s < Stages - 1)) begin : g_twiddle
      iw_fft_twiddle #(
          .Index(s / 2),
          .DataW(DataW)
      ) u_twiddle (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid_i(bf_valid),
          .first_i(bf_first),
          .re_i   (bf_re),
          .im_i   (bf_im),
          .valid_o(valid[s+1]),
          .first_o(first[s+1]),
          .re_o   (re[s+1]),
          .im_o   (im[s+1])
      );
    end else begin : g_direct
      assign valid[s+1] = bf_valid;
      assign first[s+1] = bf_first;
      assign re[s+1] = bf_re;
      assign im[s+1] = bf_im;
    end
  end

  // output rounding
  localparam logic signed [DataW-2:0] OutMax = (DataW - 1)'((1 << (SampleW - 1)) - 1);

  // only the positive side can pass the 16-bit range after rounding
  function automatic logic signed [SampleW-1:0] to_output(input logic signed [DataW-1:0] value);
    logic signed [  DataW:0] biased;
    logic signed [DataW-2:0] shifted;
    biased  = (DataW + 1)'(value) + 2;
    shifted = biased[DataW:2];
    if (shifted > OutMax) begin
      return OutMax[SampleW-1:0];
    end
    return shifted[SampleW-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      first_o <= 1'b0;
    end else begin
      valid_o <= valid[Stages];
      first_o <= first[Stages];
    end
  end

  always_ff @(posedge clk_i) begin
    data_o.re <= to_output(re[Stages]);
    data_o.im <= to_output(im[Stages]);
  end

endmodule
