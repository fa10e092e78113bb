module iw_ram_1p #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  `include "iw_assert.svh"

  // arrays of more than 4,096 bits map to sg13g2 macros in synthesis
`ifdef IW_SRAM_MACROS
  localparam bit UseMacros = Depth * Width > 4096;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
    iw_sram_1p #(
        .Depth(Depth),
        .Width(Width)
    ) u_sram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flop
    logic [Width-1:0] mem_q[Depth];

`ifdef IW_RAM_CHECK
    logic             check_write;
    logic [AddrW-1:0] check_waddr;
    logic             check_read;
    logic [AddrW-1:0] check_raddr;

    assign check_write = req_i && we_i;
    assign check_waddr = addr_i;
    assign check_read  = req_i && !we_i;
    assign check_raddr = addr_i;

    `include "iw_ram_check.svh"
`endif

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
`ifdef IW_RAM_CHECK
          rdata_o <= unwritten_read ? Width'({PoisonCopies{poison_q}}) : mem_q[addr_i];
`else
          rdata_o <= mem_q[addr_i];
`endif
        end
      end
    end
  end

  `IW_ASSERT(addr_in_range_a, !req_i || (32'(addr_i) < Depth))

endmodule
