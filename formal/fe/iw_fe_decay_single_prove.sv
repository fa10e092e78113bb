module iw_fe_decay_single_prove #(
    parameter int unsigned DataW = 8,
    parameter int unsigned CoefFracW = 3,
    parameter longint unsigned Coef = 64'd5,
    parameter longint unsigned HbCoef = 64'd7,
    // clocks of zero input after which every register is zero
    parameter int unsigned HalfbandBound = 32,
    parameter int unsigned BandpassBound = 30
) (
    input logic clk_i
);

  logic             rst_ni;
  logic [      7:0] clock_q = '0;
  logic [DataW-1:0] halfband_out;
  logic [DataW-1:0] bandpass_out;
  logic             odd_q;

  assign rst_ni = 1'b1;

  // single-multiplier section in both modes, the pair phase alternates from any start
  iw_fe_ap_single #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (Coef),
      .HbCoef   (HbCoef)
  ) u_halfband (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (1'b0),
      .halfband_i(1'b1),
      .odd_pair_i(odd_q),
      .data_i    ('0),
      .data_o    (halfband_out)
  );

  iw_fe_ap_single #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (Coef),
      .HbCoef   (HbCoef)
  ) u_bandpass (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (1'b0),
      .halfband_i(1'b0),
      .odd_pair_i(odd_q),
      .data_i    ('0),
      .data_o    (bandpass_out)
  );

  always_ff @(posedge clk_i) begin
    odd_q <= !odd_q;
    if (clock_q != '1) clock_q <= clock_q + 8'd1;
  end

  always_comb begin
    if (clock_q >= 8'(HalfbandBound)) begin
      assert (halfband_out == '0);
      assert (u_halfband.input_q == '0 && u_halfband.difference_q == '0
              && u_halfband.output_q == '0 && u_halfband.g_feed.addend_q == '0);
    end
    if (clock_q >= 8'(BandpassBound)) begin
      assert (bandpass_out == '0);
      assert (u_bandpass.input_q == '0 && u_bandpass.difference_q == '0
              && u_bandpass.output_q == '0 && u_bandpass.g_feed.addend_q == '0);
    end
  end

endmodule
