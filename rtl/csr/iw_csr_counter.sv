module iw_csr_counter #(
    parameter int unsigned Width = 32,
    parameter int unsigned IncW  = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic [ IncW-1:0] inc_i,
    output logic [Width-1:0] count_o
);

  `include "iw_assert.svh"

  localparam logic [Width-1:0] MaxCount = '1;

  logic [Width-1:0] count_q;
  logic [Width-1:0] count_d;
  logic [  Width:0] sum;

  assign sum = {1'b0, count_q} + (Width + 1)'(inc_i);

  // a clear keeps the increment of its own clock
  always_comb begin
    if (clear_i) begin
      count_d = Width'(inc_i);
    end else if (sum[Width]) begin
      count_d = MaxCount;
    end else begin
      count_d = sum[Width-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

  `IW_ASSERT(never_wraps_a, clear_i || (count_d >= count_q))

endmodule
