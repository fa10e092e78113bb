module iw_fft
  import iw_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  sym_sample_t                   sym_i,
    input  bin_shift_t  [NumCarriers-1:0] bin_shift_i,
    input  logic        [NumCarriers-1:0] restart_i,
    input  epoch_t      [NumCarriers-1:0] epoch_i,
    output bin_t                          bin_o,
    output logic        [NumCarriers-1:0] drop_o,
    output logic        [NumCarriers-1:0] drop_data_o
);

  `include "iw_assert.svh"

  localparam int unsigned Buffers = 2 * NumCarriers;
  localparam int unsigned AddrW = FftLog2;
  localparam int unsigned BufW = $clog2(Buffers);
  localparam int unsigned TagDepth = 4;
  localparam int unsigned TagPtrW = $clog2(TagDepth);

  // buffer control and scheduler
  cplx_t sym_data_q;
  logic [Buffers-1:0] write;
  logic [AddrW-1:0] write_addr;
  logic read;
  logic [BufW-1:0] read_buffer;
  logic [AddrW-1:0] read_addr;
  logic read_first;
  tag_t read_tag;
  logic [Buffers-1:0] ready;
  logic [Buffers-1:0] complete;

  always_ff @(posedge clk_i) begin
    sym_data_q <= sym_i.data;
  end

  iw_fft_sched #(
      .FftLen  (FftN),
      .Carriers(NumCarriers)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (sym_i.valid),
      .tag_i        (sym_i.tag),
      .epoch_i      (epoch_i),
      .restart_i    (restart_i),
      .write_o      (write),
      .write_addr_o (write_addr),
      .read_o       (read),
      .read_buffer_o(read_buffer),
      .read_addr_o  (read_addr),
      .read_first_o (read_first),
      .read_tag_o   (read_tag),
      .ready_o      (ready),
      .complete_o   (complete),
      .drop_o       (drop_o),
      .drop_data_o  (drop_data_o)
  );

  // symbol buffers
  logic  pipe_valid;
  logic  pipe_first;
  cplx_t pipe_data;

  iw_fft_symbuf #(
      .FftLen (FftN),
      .Buffers(Buffers)
  ) u_symbuf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (write),
      .write_addr_i (write_addr),
      .write_data_i (sym_data_q),
      .read_i       (read),
      .read_buffer_i(read_buffer),
      .read_addr_i  (read_addr),
      .read_first_i (read_first),
      .valid_o      (pipe_valid),
      .first_o      (pipe_first),
      .data_o       (pipe_data)
  );

  // transform
  logic  out_valid;
  logic  out_first;
  cplx_t out_data;

  iw_fft_pipe u_pipe (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(pipe_valid),
      .first_i(pipe_first),
      .data_i (pipe_data),
      .valid_o(out_valid),
      .first_o(out_first),
      .data_o (out_data)
  );

  // tags of the symbols inside the transform
  tag_t [TagDepth-1:0] tag_mem_q;
  logic [TagPtrW-1:0] tag_wptr_q;
  logic [TagPtrW-1:0] tag_rptr_q;
  logic [TagPtrW:0] tag_count_q;
  logic tag_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_mem_q   <= '0;
      tag_wptr_q  <= '0;
      tag_rptr_q  <= '0;
      tag_count_q <= '0;
    end else begin
      if (read_first) begin
        tag_mem_q[tag_wptr_q] <= read_tag;
        tag_wptr_q <= tag_wptr_q + 1'b1;
      end
      if (tag_pop) begin
        tag_rptr_q <= tag_rptr_q + 1'b1;
      end
      tag_count_q <= tag_count_q + (TagPtrW + 1)'(read_first) - (TagPtrW + 1)'(tag_pop);
    end
  end

  `IW_ASSERT(tag_queue_overflow_a,
             !(read_first && !tag_pop && tag_count_q == (TagPtrW + 1)'(TagDepth)))
  `IW_ASSERT(tag_queue_underflow_a, !(tag_pop && tag_count_q == '0))

  // reorder and bin shift
  iw_fft_reorder u_reorder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (out_valid),
      .first_i    (out_first),
      .data_i     (out_data),
      .tag_i      (tag_mem_q[tag_rptr_q]),
      .bin_shift_i(bin_shift_i),
      .tag_pop_o  (tag_pop),
      .bin_o      (bin_o)
  );

  `IW_ASSERT_KNOWN(bin_valid_known_a, bin_o.valid)
  `IW_ASSERT_KNOWN(drop_known_a, drop_o)

endmodule
