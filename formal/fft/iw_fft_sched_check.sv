module iw_fft_sched_check
  import iw_pkg::*;
#(
    parameter  int unsigned FftLen   = 16,
    parameter  int unsigned Carriers = NumCarriers,
    localparam int unsigned Buffers  = 2 * Carriers,
    localparam int unsigned BufW     = $clog2(Buffers),
    localparam int unsigned AgeW     = $clog2(8 * FftLen)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [Carriers-1:0] restart_i,
    input logic [ Buffers-1:0] complete_i,
    input logic                read_first_i,
    input logic [    BufW-1:0] read_buffer_i,
    input logic [Carriers-1:0] drop_i
);

  `include "iw_assert.svh"

  localparam int unsigned MaxAge = 3 * FftLen + 1;

  // shadow of every completed symbol until it is read
  logic [Buffers-1:0] pending_q;
  logic [Buffers-1:0][2:0] seq_q;
  logic [Buffers-1:0][AgeW-1:0] age_q;
  logic [Carriers-1:0][2:0] done_seq_q;
  logic [Carriers-1:0][2:0] start_seq_q;
  logic start_unready;
  logic start_out_of_order;
  logic complete_twice;
  logic [Buffers-1:0] too_old;

  always_comb begin
    start_unready = read_first_i && !pending_q[read_buffer_i];
    start_out_of_order = read_first_i && (seq_q[read_buffer_i] != start_seq_q[read_buffer_i/2]);
    complete_twice = |(complete_i & pending_q);
    for (int b = 0; b < Buffers; b++) begin
      too_old[b] = pending_q[b] && (32'(age_q[b]) > MaxAge);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      seq_q       <= '0;
      age_q       <= '0;
      done_seq_q  <= '0;
      start_seq_q <= '0;
    end else begin
      for (int b = 0; b < Buffers; b++) begin
        if (pending_q[b] && !too_old[b]) begin
          age_q[b] <= age_q[b] + 1'b1;
        end
      end
      if (read_first_i) begin
        pending_q[read_buffer_i] <= 1'b0;
        start_seq_q[read_buffer_i/2] <= start_seq_q[read_buffer_i/2] + 1'b1;
      end
      for (int b = 0; b < Buffers; b++) begin
        if (complete_i[b]) begin
          pending_q[b] <= 1'b1;
          age_q[b] <= AgeW'(1);
          seq_q[b] <= done_seq_q[b/2];
          done_seq_q[b/2] <= done_seq_q[b/2] + 1'b1;
        end
      end
      // flushed symbols are skipped in the read order
      for (int c = 0; c < Carriers; c++) begin
        if (restart_i[c]) begin
          for (int k = 0; k < 2; k++) begin
            if (!(read_first_i && 32'(read_buffer_i) == 2 * c + k)) begin
              pending_q[2*c+k] <= 1'b0;
            end
          end
          start_seq_q[c] <= done_seq_q[c];
        end
      end
    end
  end

  `IW_ASSERT(read_once_a, !start_unready)
  `IW_ASSERT(read_in_order_a, !start_out_of_order)
  `IW_ASSERT(complete_free_a, !complete_twice)
  `IW_ASSERT(wait_bound_a, too_old == '0)
  `IW_ASSERT(no_drop_a, drop_i == '0)

  `IW_PROVE(read_once_p, !start_unready)
  `IW_PROVE(read_in_order_p, !start_out_of_order)
  `IW_PROVE(complete_free_p, !complete_twice)
  `IW_PROVE(wait_bound_p, too_old == '0)
  `IW_PROVE(no_drop_p, drop_i == '0)

endmodule
