module iw_fe_single_prove #(
    parameter int unsigned DataW = 8,
    parameter int unsigned CoefFracW = 3,
    parameter longint unsigned Coef = 64'd7,
    parameter longint unsigned HbCoef = 64'd5
) (
    input logic             clk_i,
    input logic [DataW-1:0] data_i
);

  logic first_q = 1'b1;
  logic rst_ni;
  logic odd_q;
  logic step_q;

  assign rst_ni = !first_q;

  // the pair phase alternates, and the serial forms step with the section's own enable
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    if (!rst_ni) begin
      odd_q  <= 1'b0;
      step_q <= 1'b0;
    end else begin
      odd_q  <= !odd_q;
      step_q <= !odd_q;
    end
  end

  // bandpass: one step every other clock against the serial section with Coef
  logic [DataW-1:0] bandpass_out;
  logic [DataW-1:0] bandpass_reference;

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
      .data_i    (data_i),
      .data_o    (bandpass_out)
  );

  iw_fe_ap_serial #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (Coef)
  ) u_bandpass_reference (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (1'b0),
      .enable_i(step_q),
      .data_i  (data_i),
      .data_o  (bandpass_reference)
  );

  // halfband: a step every clock against the serial section with HbCoef, after the first
  // clock, in which the section's mode register still holds its reset value
  logic [DataW-1:0] halfband_out;
  logic [DataW-1:0] halfband_reference;
  logic             first_step_q = 1'b1;

  always_ff @(posedge clk_i) begin
    if (rst_ni) first_step_q <= 1'b0;
  end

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
      .data_i    (data_i),
      .data_o    (halfband_out)
  );

  iw_fe_ap_serial #(
      .DataW    (DataW),
      .CoefFracW(CoefFracW),
      .Coef     (HbCoef)
  ) u_halfband_reference (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (1'b0),
      .enable_i(rst_ni && !first_step_q),
      .data_i  (data_i),
      .data_o  (halfband_reference)
  );

  always_comb begin
    if (rst_ni) begin
      assert (bandpass_out == bandpass_reference);
      assert (halfband_out == halfband_reference);
    end
  end

endmodule
