module iw_ram_2p #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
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
    iw_sram_2p #(
        .Depth(Depth),
        .Width(Width)
    ) u_sram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flop
    logic [Width-1:0] mem_q[Depth];

`ifdef IW_RAM_CHECK
    logic             check_write;
    logic [AddrW-1:0] check_waddr;
    logic             check_read;
    logic [AddrW-1:0] check_raddr;

    assign check_write = we_i;
    assign check_waddr = waddr_i;
    assign check_read  = re_i;
    assign check_raddr = raddr_i;

    `include "iw_ram_check.svh"
`endif

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
`ifdef IW_RAM_CHECK
        rdata_o <= unwritten_read ? Width'({PoisonCopies{poison_q}}) : mem_q[raddr_i];
`else
        rdata_o <= mem_q[raddr_i];
`endif
      end
    end
  end

  // the macro returns undefined data on a same-address collision
  `IW_ASSERT(no_collision_a, !(we_i && re_i && (waddr_i == raddr_i)))
  `IW_ASSERT(waddr_in_range_a, !we_i || (32'(waddr_i) < Depth))
  `IW_ASSERT(raddr_in_range_a, !re_i || (32'(raddr_i) < Depth))

endmodule
