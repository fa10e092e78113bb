module iw_sync_derot
  import iw_pkg::*;
  import iw_sync_pkg::*;
  import iw_sync_tables_pkg::CordicAtan;
  import iw_sync_tables_pkg::CordicStages;
#(
    parameter int unsigned PadStages = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  derot_row_t                    row_i,
    input  logic        [NumCarriers-1:0] restart_i,
    input  epoch_t      [NumCarriers-1:0] epoch_i,
    output sym_sample_t                   sym_o,
    output logic        [NumCarriers-1:0] data_start_o
);

  `include "iw_assert.svh"

  localparam int unsigned GainW = 16;
  localparam logic [GainW-1:0] InvGain = 16'd19898;
  localparam int unsigned GainShift = 15;
  localparam int unsigned ProdW = CordicW + GainW;
  localparam int unsigned Stages = CordicStages + 1;

  typedef logic signed [CordicW-1:0] work_t;

  typedef struct packed {
    tag_t tag;
    logic signed [AngleW-1:0] angle;
    work_t x;
    work_t y;
  } stage_t;

  // quarter-turn pre-rotation
  derot_row_t in_q;
  stage_t pipe_q[Stages];
  logic [Stages-1:0] pipe_valid_q;
  logic [1:0] quadrant;
  logic signed [AngleW-1:0] residual;
  work_t in_x, in_y;

  assign quadrant = 2'((in_q.angle + AngleW'(2 ** (AngleW - 3))) >> (AngleW - 2));
  assign residual = $signed(in_q.angle) - $signed({quadrant, {(AngleW - 2) {1'b0}}});
  assign in_x = CordicW'(in_q.data.re) <<< CordicFracW;
  assign in_y = CordicW'(in_q.data.im) <<< CordicFracW;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
      pipe_valid_q <= '0;
    end else begin
      in_q <= row_i;
      pipe_valid_q <= {pipe_valid_q[Stages-2:0], in_q.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_q[0].tag   <= in_q.tag;
    pipe_q[0].angle <= residual;
    unique case (quadrant)
      2'd0: begin
        pipe_q[0].x <= in_x;
        pipe_q[0].y <= in_y;
      end
      2'd1: begin
        pipe_q[0].x <= -in_y;
        pipe_q[0].y <= in_x;
      end
      2'd2: begin
        pipe_q[0].x <= -in_x;
        pipe_q[0].y <= -in_y;
      end
      default: begin
        pipe_q[0].x <= in_y;
        pipe_q[0].y <= -in_x;
      end
    endcase

    // micro-rotations
    for (int s = 1; s < Stages; s++) begin
      pipe_q[s].tag <= pipe_q[s-1].tag;
      if (pipe_q[s-1].angle >= 0) begin
        pipe_q[s].x <= pipe_q[s-1].x - (pipe_q[s-1].y >>> (s - 1));
        pipe_q[s].y <= pipe_q[s-1].y + (pipe_q[s-1].x >>> (s - 1));
        pipe_q[s].angle <= pipe_q[s-1].angle - CordicAtan[s-1];
      end else begin
        pipe_q[s].x <= pipe_q[s-1].x + (pipe_q[s-1].y >>> (s - 1));
        pipe_q[s].y <= pipe_q[s-1].y - (pipe_q[s-1].x >>> (s - 1));
        pipe_q[s].angle <= pipe_q[s-1].angle + CordicAtan[s-1];
      end
    end
  end

  // gain compensation, rounding and saturation
  logic gain_valid_q;
  tag_t gain_tag_q;
  logic signed [ProdW-1:0] gain_x_q, gain_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_valid_q <= 1'b0;
    end else begin
      gain_valid_q <= pipe_valid_q[Stages-1];
    end
  end

  always_ff @(posedge clk_i) begin
    gain_tag_q <= pipe_q[Stages-1].tag;
    gain_x_q   <= ProdW'(pipe_q[Stages-1].x) * $signed({1'b0, InvGain});
    gain_y_q   <= ProdW'(pipe_q[Stages-1].y) * $signed({1'b0, InvGain});
  end

  function automatic logic signed [SampleW-1:0] round_sat(logic signed [ProdW-1:0] value);
    logic signed [ProdW-1:0] rounded;
    rounded = (value + ProdW'(2 ** (GainShift + CordicFracW - 1))) >>> (GainShift + CordicFracW);
    if (rounded > ProdW'(2 ** (SampleW - 1) - 1)) begin
      return SampleW'(2 ** (SampleW - 1) - 1);
    end
    if (rounded < -ProdW'(2 ** (SampleW - 1))) begin
      return SampleW'(-(2 ** (SampleW - 1)));
    end
    return SampleW'(rounded);
  endfunction

  sym_sample_t out_q[PadStages+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s <= PadStages; s++) begin
        out_q[s] <= '0;
      end
    end else begin
      out_q[0].valid <= gain_valid_q;
      out_q[0].tag <= gain_tag_q;
      out_q[0].data.re <= round_sat(gain_x_q);
      out_q[0].data.im <= round_sat(gain_y_q);
      for (int s = 1; s <= PadStages; s++) begin
        out_q[s] <= out_q[s-1];
      end
    end
  end

  // a restart of the carrier voids what is still in flight
  always_comb begin
    sym_o = out_q[PadStages];
    sym_o.valid = out_q[PadStages].valid &&
        (out_q[PadStages].tag.epoch == epoch_i[out_q[PadStages].tag.carrier]);
  end

  // The first sample of a data symbol still raises data_start in its carrier's restart clock,
  // although the epoch compare drops it, because the events of that clock are counted for the
  // symbols before the restart.
  logic out_head;
  carrier_t out_carrier;
  epoch_t out_epoch;

  assign out_head = out_q[PadStages].valid && out_q[PadStages].tag.first &&
      (out_q[PadStages].tag.kind == SymD);
  assign out_carrier = out_q[PadStages].tag.carrier;
  assign out_epoch = out_q[PadStages].tag.epoch;

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      data_start_o[c] = out_head && (out_carrier == carrier_t'(c)) &&
          ((out_epoch == epoch_i[c]) || (restart_i[c] && (out_epoch == epoch_t'(epoch_i[c] - 1'b1))));
    end
  end

  `IW_ASSERT_KNOWN(out_valid_known_a, sym_o.valid)
  `IW_ASSERT(start_on_head_a, !sym_o.valid || !out_head || data_start_o[out_carrier])

endmodule
