module iw_fe_decay_prove #(
    parameter int unsigned DataW = 8,
    parameter int unsigned CoefFracW = 3,
    parameter longint unsigned Coef = 64'd7,
    // the fewest guard bits with which this loop provably decays
    parameter int unsigned GuardW = 3,
    // clocks of zero input after which every register is zero
    parameter int unsigned SerialBound = 30,
    parameter int unsigned LookaheadBound = 20
) (
    input logic clk_i
);

  logic                        rst_ni;
  logic [      7:0]            clock_q = '0;
  logic [DataW-1:0]            serial_out;
  logic [      1:0][DataW-1:0] lookahead_out;

  assign rst_ni = 1'b1;

  // registers start anywhere, the input is zero from the first clock
  iw_fe_ap_serial #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (Coef)
  ) u_serial (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (1'b0),
      .enable_i(1'b1),
      .data_i  ('0),
      .data_o  (serial_out)
  );

  iw_fe_ap_lookahead #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (Coef),
      .GuardW   (GuardW)
  ) u_lookahead (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i('0),
      .data_o(lookahead_out)
  );

  always_ff @(posedge clk_i) begin
    if (clock_q != '1) clock_q <= clock_q + 8'd1;
  end

  // outputs only, so the proof reads no register names; once the zero input has passed the
  // pipeline, a zero output leaves every register of the section zero
  always_comb begin
    if (clock_q >= 8'(SerialBound)) begin
      assert (serial_out == '0);
    end
    if (clock_q >= 8'(LookaheadBound)) begin
      assert (lookahead_out == '0);
    end
  end

endmodule
