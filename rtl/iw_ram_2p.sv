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
    // Simulation only. Under +iw_ram_unwritten a word not written since reset reads as fresh
    // pseudo-random bits. A write in a clock with rst_ni low does not count as written, and a
    // read in such a clock is not counted.
    localparam int unsigned PoisonCopies = (Width + 63) / 64;

    bit                          unwritten_mode;
    logic            [Depth-1:0] written_q;
    logic                        unwritten_read;
    logic            [     63:0] poison_q;
    longint unsigned             unwritten_reads_q;
    longint unsigned             first_address_q;
    time                         first_time_q;

    // xorshift64
    function automatic logic [63:0] poison_step(logic [63:0] value);
      logic [63:0] step;
      step = value ^ (value << 13);
      step = step ^ (step >> 7);
      return step ^ (step << 17);
    endfunction

    initial begin
      unwritten_mode    = $test$plusargs("iw_ram_unwritten");
      written_q         = '0;
      poison_q          = 64'h9e37_79b9_7f4a_7c15;
      unwritten_reads_q = 0;
    end

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q <= '0;
      end else if (we_i) begin
        written_q[waddr_i] <= 1'b1;
      end
    end

    assign unwritten_read = unwritten_mode && re_i && !written_q[raddr_i];

    always @(posedge clk_i) begin
      if (unwritten_read) begin
        poison_q <= poison_step(poison_q);
        if (rst_ni) begin
          if (unwritten_reads_q == 0) begin
            first_address_q <= 64'(raddr_i);
            first_time_q    <= $time;
          end
          unwritten_reads_q <= unwritten_reads_q + 1;
        end
      end
    end

    final begin
      if (unwritten_mode) begin
        if (unwritten_reads_q == 0) begin
          $display("MEASURED ram-unwritten %m reads 0");
        end else begin
          $display("MEASURED ram-unwritten %m reads %0d first address %0d at %0t",
                   unwritten_reads_q, first_address_q, first_time_q);
        end
      end
    end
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
