module iw_chest_cordic_pipe
  import iw_chest_tables_pkg::*;
#(
    parameter int unsigned Width = 22,
    parameter int unsigned SideW = 12
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic signed [Width-1:0] x_i,
    input  logic signed [Width-1:0] y_i,
    input  logic        [     15:0] angle_i,
    input  logic        [SideW-1:0] side_i,
    output logic                    valid_o,
    output logic signed [Width-1:0] x_o,
    output logic signed [Width-1:0] y_o,
    output logic        [SideW-1:0] side_o
);

  `include "iw_assert.svh"

  localparam int unsigned Stages = CordicIter + 1;

  logic valid_q[Stages];
  logic signed [Width-1:0] x_q[Stages];
  logic signed [Width-1:0] y_q[Stages];
  logic signed [15:0] z_q[Stages];
  logic [SideW-1:0] side_q[Stages];

  // half-turn pre-rotation for angles in [1/4, 3/4)
  logic flip;
  assign flip = angle_i[15] ^ angle_i[14];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Stages; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= valid_i;
      for (int s = 1; s < Stages; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    x_q[0] <= flip ? -x_i : x_i;
    y_q[0] <= flip ? -y_i : y_i;
    z_q[0] <= flip ? signed'(angle_i - 16'h8000) : signed'(angle_i);
    side_q[0] <= side_i;
    for (int s = 1; s < Stages; s++) begin
      if (z_q[s-1] >= 0) begin
        x_q[s] <= x_q[s-1] - (y_q[s-1] >>> (s - 1));
        y_q[s] <= y_q[s-1] + (x_q[s-1] >>> (s - 1));
        z_q[s] <= z_q[s-1] - signed'(CordicAtan[s-1]);
      end else begin
        x_q[s] <= x_q[s-1] + (y_q[s-1] >>> (s - 1));
        y_q[s] <= y_q[s-1] - (x_q[s-1] >>> (s - 1));
        z_q[s] <= z_q[s-1] + signed'(CordicAtan[s-1]);
      end
      side_q[s] <= side_q[s-1];
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign x_o = x_q[Stages-1];
  assign y_o = y_q[Stages-1];
  assign side_o = side_q[Stages-1];

  `IW_ASSERT_KNOWN(valid_known_a, valid_o)

endmodule
