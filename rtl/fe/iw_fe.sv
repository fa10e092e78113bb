module iw_fe
  import iw_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic         [   AdcLanes-1:0][AdcW-1:0] adc_data_i,
    input  carrier_cfg_t [NumCarriers-1:0]           cfg_i,
    input  logic         [NumCarriers-1:0]           restart_i,
    output logic         [NumCarriers-1:0]           valid_o,
    output logic         [NumCarriers-1:0][ FeW-1:0] data_o,
    output fe_plan_t     [NumCarriers-1:0]           plan_o
);

  `include "iw_assert.svh"

  localparam int unsigned DataW = 20;
  localparam int unsigned FracW = 6;
  // clocks from the plan load until the stage-2 filters have settled
  localparam int unsigned Settle = 512;
  localparam int unsigned SettleW = $clog2(Settle + 1);

  // shared stage 1
  logic [1:0][DataW-1:0] lowpass;
  logic [1:0][DataW-1:0] highpass;
  logic [1:0][DataW-1:0] bandpass;
  logic [1:0]            phase;

  iw_fe_stage1 #(
      .DataW(DataW),
      .FracW(FracW)
  ) u_stage1 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .adc_data_i(adc_data_i),
      .lowpass_o (lowpass),
      .highpass_o(highpass),
      .bandpass_o(bandpass),
      .phase_o   (phase)
  );

  // per carrier planner and stage 2
  for (genvar carrier = 0; carrier < NumCarriers; carrier++) begin : g_carrier
    fe_plan_t                  plan;
    logic                      run;
    logic signed [    FeW-1:0] stage2_data;
    logic        [SettleW-1:0] settle_q;
    logic                      valid_q;

    iw_fe_planner u_planner (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .restart_i    (restart_i[carrier]),
        .enable_i     (cfg_i[carrier].enable),
        .center_freq_i(cfg_i[carrier].center_freq),
        .plan_o       (plan),
        .run_o        (run)
    );

    iw_fe_stage2 #(
        .DataW(DataW),
        .FracW(FracW)
    ) u_stage2 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .run_i     (run),
        .stage1_i  (plan.stage1),
        .stage2_i  (plan.stage2),
        .lowpass_i (lowpass),
        .highpass_i(highpass),
        .bandpass_i(bandpass),
        .phase_i   (phase),
        .data_o    (stage2_data)
    );

    // settling count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        settle_q <= '0;
        valid_q  <= 1'b0;
      end else if (!run || restart_i[carrier]) begin
        settle_q <= '0;
        valid_q  <= 1'b0;
      end else if (settle_q != SettleW'(Settle)) begin
        settle_q <= settle_q + SettleW'(1);
      end else begin
        valid_q <= 1'b1;
      end
    end

    assign plan_o[carrier]  = plan;
    assign valid_o[carrier] = valid_q;
    assign data_o[carrier]  = valid_q ? stage2_data : '0;

    `IW_ASSERT(ValidNeedsPlan, valid_q |-> plan.ok)
    `IW_ASSERT_KNOWN(PlanKnown, plan)
  end

endmodule
