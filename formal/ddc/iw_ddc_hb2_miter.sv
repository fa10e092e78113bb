module iw_ddc_hb2_miter
  import iw_pkg::*;
  import iw_ddc_pkg::*;
#(
    parameter int unsigned Victim = 0
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic      [NumCarriers-1:0] valid_i,
    input hb1_cplx_t [NumCarriers-1:0] data_i,
    input hb1_cplx_t                   victim_data_i
);

  `include "iw_assert.svh"
  `include "iw_formal.svh"

  localparam carrier_t VictimCarrier = carrier_t'(Victim);

  // reset in the first clock only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk_i) rst_ni == started_q);

  carrier_t slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + carrier_t'(1);
    end
  end

  // copy b differs from copy a in the victim carrier only, and only out of reset
  // because hb2 takes the taps of the reset clock under the carrier label of the clock before
  hb1_cplx_t [NumCarriers-1:0] data_b;

  always_comb begin
    data_b = data_i;
    if (rst_ni) begin
      data_b[Victim] = victim_data_i;
    end
  end

  carrier_t carrier_a, carrier_b;
  cplx_t out_a, out_b;

  iw_ddc_hb2 u_a (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .slot_i   (slot_q),
      .valid_i  (valid_i),
      .data_i   (data_i),
      .carrier_o(carrier_a),
      .data_o   (out_a)
  );

  iw_ddc_hb2 u_b (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .slot_i   (slot_q),
      .valid_i  (valid_i),
      .data_i   (data_b),
      .carrier_o(carrier_b),
      .data_o   (out_b)
  );

  `IW_CHECK(hb2_same_carrier_a, carrier_a == carrier_b)
  `IW_CHECK(hb2_isolated_a, (carrier_a != VictimCarrier) |-> (out_a == out_b))
  `IW_PROVE(hb2_same_carrier_p, carrier_a == carrier_b)
  `IW_PROVE(hb2_isolated_p, (carrier_a == VictimCarrier) || (out_a == out_b))

endmodule
