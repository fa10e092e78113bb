module iw_ddc
  import iw_pkg::*;
  import iw_ddc_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic        [NumCarriers-1:0]          valid_i,
    input  logic        [NumCarriers-1:0][FeW-1:0] data_i,
    input  fe_plan_t    [NumCarriers-1:0]          plan_i,
    input  logic        [NumCarriers-1:0]          restart_i,
    output mux_sample_t                            sample_o
);

  `include "iw_assert.svh"

  // hb1 of carrier c takes its real part when slot + Hb1Offset - c is even
  localparam carrier_t Hb1Offset = carrier_t'((Latency - MixerDepth - 1) % NumCarriers);

  carrier_t slot_q;
  carrier_t next_slot;
  logic [NumCarriers-1:0] run;
  logic [NumCarriers-1:0] ready;
  logic [NumCarriers-1:0] plan_ok;
  logic next_plan_ok;
  logic next_run;
  logic [RunCountW-1:0] run_count_q[NumCarriers];
  logic [RunCountW-1:0] run_count_d[NumCarriers];

  mix_cplx_t [NumCarriers-1:0] mix;
  logic [NumCarriers-1:0] hb1_first;
  logic [NumCarriers-1:0] hb1_valid;
  hb1_cplx_t [NumCarriers-1:0] hb1_data;
  carrier_t hb2_out_carrier;
  cplx_t hb2_data;

  logic valid_q;
  cplx_t data_q;

  // slot counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= next_slot;
    end
  end

  assign next_slot = slot_q + carrier_t'(1);

  // per-carrier datapath
  for (genvar c = 0; c < NumCarriers; c++) begin : gen_carrier
    iw_ddc_mixer u_mixer (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (valid_i[c]),
        .data_i   (data_i[c]),
        .plan_i   (plan_i[c]),
        .restart_i(restart_i[c]),
        .mix_o    (mix[c])
    );

    localparam logic Parity = Hb1Offset[0] ^ c[0];

    assign hb1_first[c] = slot_q[0] == Parity;

    iw_ddc_hb1 #(
        .FirstAtReset(!Parity)
    ) u_hb1 (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .first_i(hb1_first[c]),
        .mix_i  (mix[c]),
        .valid_o(hb1_valid[c]),
        .data_o (hb1_data[c])
    );
  end

  // shared second halfband

  iw_ddc_hb2 u_hb2 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .slot_i   (slot_q),
      .valid_i  (hb1_valid),
      .data_i   (hb1_data),
      .carrier_o(hb2_out_carrier),
      .data_o   (hb2_data)
  );

  // run counters
  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      plan_ok[c] = plan_i[c].ok;
      run[c] = valid_i[c] && plan_i[c].ok && !restart_i[c];
      if (!run[c]) begin
        run_count_d[c] = '0;
      end else if (run_count_q[c] == RunCountW'(SettleClocks)) begin
        run_count_d[c] = run_count_q[c];
      end else begin
        run_count_d[c] = run_count_q[c] + RunCountW'(1);
      end
      // same as run_count_d == SettleClocks, without the counter update on the path from run
      ready[c] = run[c] && (run_count_q[c] >= RunCountW'(SettleClocks - 1));
    end
  end

  assign next_plan_ok = plan_ok[next_slot];
  assign next_run = run[next_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCarriers; c++) begin
        run_count_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumCarriers; c++) begin
        run_count_q[c] <= run_count_d[c];
      end
    end
  end

  // Output register. The data are zeroed behind the register, so that the run inputs of the clock
  // reach one flop and not all thirty-three.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      data_q  <= '0;
    end else begin
      valid_q <= ready[next_slot];
      data_q  <= hb2_data;
    end
  end

  assign sample_o.valid   = valid_q;
  assign sample_o.carrier = slot_q;
  assign sample_o.data    = valid_q ? data_q : '0;

  `IW_ASSERT(Hb2CarrierInSlot, hb2_out_carrier == next_slot)
  `IW_ASSERT(ValidNeedsPlan, sample_o.valid |-> $past(next_plan_ok))
  `IW_ASSERT(ValidNeedsRun, sample_o.valid |-> $past(next_run))
  `IW_ASSERT_KNOWN(SampleKnown, sample_o)

endmodule
