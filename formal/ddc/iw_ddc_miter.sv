module iw_ddc_miter
  import iw_pkg::*;
#(
    parameter int unsigned Victim = 0
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic     [NumCarriers-1:0]          valid_i,
    input logic     [NumCarriers-1:0][FeW-1:0] data_i,
    input fe_plan_t [NumCarriers-1:0]          plan_i,
    input logic     [NumCarriers-1:0]          restart_i,
    input logic                                victim_valid_i,
    input logic     [        FeW-1:0]          victim_data_i,
    input fe_plan_t                            victim_plan_i,
    input logic                                victim_restart_i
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

  // copy b differs from copy a in every input of the victim carrier, out of reset
  logic     [NumCarriers-1:0]          valid_b;
  logic     [NumCarriers-1:0][FeW-1:0] data_b;
  fe_plan_t [NumCarriers-1:0]          plan_b;
  logic     [NumCarriers-1:0]          restart_b;

  always_comb begin
    valid_b   = valid_i;
    data_b    = data_i;
    plan_b    = plan_i;
    restart_b = restart_i;
    if (rst_ni) begin
      valid_b[Victim]   = victim_valid_i;
      data_b[Victim]    = victim_data_i;
      plan_b[Victim]    = victim_plan_i;
      restart_b[Victim] = victim_restart_i;
    end
  end

  mux_sample_t sample_a, sample_b;

  iw_ddc u_a (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_i),
      .data_i   (data_i),
      .plan_i   (plan_i),
      .restart_i(restart_i),
      .sample_o (sample_a)
  );

  iw_ddc u_b (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_b),
      .data_i   (data_b),
      .plan_i   (plan_b),
      .restart_i(restart_b),
      .sample_o (sample_b)
  );

  `IW_CHECK(ddc_same_carrier_a, sample_a.carrier == sample_b.carrier)
  `IW_CHECK(ddc_isolated_a, (sample_a.carrier != VictimCarrier) |-> (sample_a == sample_b))
  `IW_PROVE(ddc_same_carrier_p, sample_a.carrier == sample_b.carrier)
  `IW_PROVE(ddc_isolated_p, (sample_a.carrier == VictimCarrier) || (sample_a == sample_b))

  // another carrier's sample leaves while the victim runs
  cover property (@(posedge clk_i) rst_ni && sample_a.valid && (sample_a.carrier != VictimCarrier)
      && sample_b.valid);

endmodule
