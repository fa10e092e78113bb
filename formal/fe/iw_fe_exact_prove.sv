module iw_fe_exact_prove #(
    parameter int unsigned DataW = 20,
    parameter int unsigned CoefFracW = 3,
    parameter longint unsigned Coef = 64'd5,
    parameter int unsigned GuardW = 1,
    // clocks from reset over which nothing rounds, two samples each
    parameter int unsigned Depth = 2,
    parameter int unsigned ValueW = 4
) (
    input logic                   clk_i,
    input logic [1:0][ValueW-1:0] value_i
);

  // inputs are multiples of 2^(2 Depth CoefFracW), so the exact output stays an integer
  localparam int unsigned ScaleW = 2 * Depth * CoefFracW;
  localparam int unsigned WideW = DataW + CoefFracW + 4;

  typedef logic signed [WideW-1:0] wide_t;

  logic                  first_q = 1'b1;
  logic                  rst_ni;
  logic [7:0]            clock_q = '0;
  logic [1:0][DataW-1:0] data;
  logic [1:0][DataW-1:0] section_out;

  assign rst_ni = !first_q;

  for (genvar phase = 0; phase < 2; phase++) begin : g_phase
    assign data[phase] = DataW'(signed'(value_i[phase])) <<< ScaleW;
  end

  iw_fe_ap_lookahead #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (Coef),
      .GuardW   (GuardW)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(data),
      .data_o(section_out)
  );

  // the original serial allpass y[n] = a x[n] + x[n-1] - a y[n-1], exact
  wide_t last_x_q;
  wide_t last_y_q;
  wide_t [1:0] reference_d;
  wide_t [1:0] reference_q;
  wide_t [1:0] reference_late_q;
  wide_t [1:0] reference_later_q;
  wide_t [1:0] reference_last_q;
  logic [1:0] exact;

  always_comb begin
    wide_t previous_x;
    wide_t previous_y;
    wide_t sum;
    previous_x = last_x_q;
    previous_y = last_y_q;
    for (int phase = 0; phase < 2; phase++) begin
      sum = wide_t'(Coef) * wide_t'(signed'(data[phase])) + (previous_x <<< CoefFracW)
            - wide_t'(Coef) * previous_y;
      exact[phase] = sum[CoefFracW-1:0] == '0;
      reference_d[phase] = sum >>> CoefFracW;
      previous_x = wide_t'(signed'(data[phase]));
      previous_y = reference_d[phase];
    end
  end

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    if (!rst_ni) begin
      last_x_q          <= '0;
      last_y_q          <= '0;
      reference_q       <= '0;
      reference_late_q  <= '0;
      reference_later_q <= '0;
      reference_last_q  <= '0;
      clock_q           <= '0;
    end else begin
      last_x_q          <= wide_t'(signed'(data[1]));
      last_y_q          <= reference_d[1];
      reference_q       <= reference_d;
      reference_late_q  <= reference_q;
      reference_later_q <= reference_late_q;
      reference_last_q  <= reference_later_q;
      if (clock_q != '1) clock_q <= clock_q + 8'd1;
    end
  end

  // the section output lags its input by four clocks
  always_comb begin
    if (rst_ni && clock_q < 8'(Depth)) begin
      assert (exact == 2'b11);
    end
    if (rst_ni && clock_q >= 8'd4 && clock_q < 8'(Depth + 4)) begin
      assert (wide_t'(signed'(section_out[0])) == reference_last_q[0]);
      assert (wide_t'(signed'(section_out[1])) == reference_last_q[1]);
    end
  end

endmodule
