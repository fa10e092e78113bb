module iw_chest_cordic_iter
  import iw_chest_tables_pkg::*;
#(
    parameter int unsigned Width = 34
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    start_i,
    input  logic                    vector_i,
    input  logic signed [Width-1:0] x_i,
    input  logic signed [Width-1:0] y_i,
    input  logic        [     15:0] angle_i,
    output logic                    busy_o,
    output logic                    done_o,
    output logic signed [Width-1:0] x_o,
    output logic signed [Width-1:0] y_o,
    output logic        [     15:0] angle_o
);

  `include "iw_assert.svh"

  logic busy_q;
  logic vector_q;
  logic [3:0] iter_q;
  logic signed [Width-1:0] x_q, y_q;
  logic signed [15:0] z_q;

  // an iteration takes two clocks, shift then add, so the barrel shift and the adder
  // never share a clock
  logic half_q;
  logic toward_q;
  logic signed [Width-1:0] x_shift_q, y_shift_q;
  logic x_round_q, y_round_q;
  logic [$clog2(Width)-1:0] round_bit;

  // half-turn first step keeps the iterations inside their range
  logic flip;
  assign flip = vector_i ? x_i[Width-1] : (angle_i[15] ^ angle_i[14]);

  assign round_bit = $clog2(Width)'(iter_q - 1'b1);

  logic toward;
  assign toward = vector_q ? (y_q < 0) : (z_q >= 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      done_o   <= 1'b0;
      iter_q   <= '0;
      half_q   <= 1'b0;
      vector_q <= 1'b0;
    end else begin
      done_o <= busy_q && half_q && (iter_q == 4'(CordicIter - 1));
      if (start_i) begin
        busy_q   <= 1'b1;
        iter_q   <= '0;
        half_q   <= 1'b0;
        vector_q <= vector_i;
      end else if (busy_q) begin
        half_q <= !half_q;
        if (half_q) begin
          iter_q <= iter_q + 1'b1;
          if (iter_q == 4'(CordicIter - 1)) begin
            busy_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      x_q <= flip ? -x_i : x_i;
      y_q <= flip ? -y_i : y_i;
      if (vector_i) begin
        z_q <= flip ? 16'sh8000 : 16'sh0000;
      end else begin
        z_q <= flip ? signed'(angle_i - 16'h8000) : signed'(angle_i);
      end
    end else if (busy_q && !half_q) begin
      x_shift_q <= x_q >>> iter_q;
      y_shift_q <= y_q >>> iter_q;
      x_round_q <= (iter_q != '0) && x_q[round_bit];
      y_round_q <= (iter_q != '0) && y_q[round_bit];
      toward_q  <= toward;
    end else if (busy_q) begin
      // rotation drives z to zero, vectoring drives y to zero. The shifted terms are rounded
      // half up by the bit below the shift, because a floor in every step biases the magnitude.
      if (toward_q) begin
        x_q <= x_q - y_shift_q - Width'(y_round_q);
        y_q <= y_q + x_shift_q + Width'(x_round_q);
        z_q <= z_q - signed'(CordicAtan[iter_q]);
      end else begin
        x_q <= x_q + y_shift_q + Width'(y_round_q);
        y_q <= y_q - x_shift_q - Width'(x_round_q);
        z_q <= z_q + signed'(CordicAtan[iter_q]);
      end
    end
  end

  assign busy_o = busy_q;
  assign x_o = x_q;
  assign y_o = y_q;
  assign angle_o = z_q;

  `IW_ASSERT(start_when_idle_a, !start_i || !busy_q)

endmodule
