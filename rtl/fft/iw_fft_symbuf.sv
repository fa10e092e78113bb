module iw_fft_symbuf
  import iw_pkg::*;
#(
    parameter  int unsigned FftLen  = FftN,
    parameter  int unsigned Buffers = 2 * NumCarriers,
    localparam int unsigned AddrW   = $clog2(FftLen),
    localparam int unsigned BufW    = $clog2(Buffers)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic  [Buffers-1:0] write_i,
    input  logic  [  AddrW-1:0] write_addr_i,
    input  cplx_t               write_data_i,
    input  logic                read_i,
    input  logic  [   BufW-1:0] read_buffer_i,
    input  logic  [  AddrW-1:0] read_addr_i,
    input  logic                read_first_i,
    output logic                valid_o,
    output logic                first_o,
    output cplx_t               data_o
);

  `include "iw_assert.svh"

cplx_t [Buffers-1:0] read_data;

  for (genvar b = 0; b < Buffers; b++) begin : g_buffer
    logic selected;
    logic request;

    assign selected = read_i && (read_buffer_i == BufW'(b));
    assign request  = write_i[b] || selected;

    iw_ram_1p #(
        .Depth(FftLen),
        .Width($bits(cplx_t))
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (request),
        .we_i   (write_i[b]),
        .addr_i (write_i[b] ? write_addr_i : read_addr_i),
        .wdata_i(write_data_i),
        .rdata_o(read_data[b])
    );

    `IW_ASSERT(write_while_read_a, !(write_i[b] && selected))
  end

  // ram output of the buffer read last clock
  logic read_q;
  logic read_first_q;
  logic [BufW-1:0] read_buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= 1'b0;
      read_first_q  <= 1'b0;
      read_buffer_q <= '0;
      valid_o       <= 1'b0;
      first_o       <= 1'b0;
    end else begin
      read_q        <= read_i;
      read_first_q  <= read_first_i;
      read_buffer_q <= read_buffer_i;
      valid_o       <= read_q;
      first_o       <= read_first_q;
    end
  end

  always_ff @(posedge clk_i) begin
    data_o <= read_data[read_buffer_q];
  end

endmodule
