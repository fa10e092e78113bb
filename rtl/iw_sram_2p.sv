module iw_sram_2p #(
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

  import iw_sram_pkg::*;

  localparam int unsigned MacroDepth = macro_depth(Depth);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned Columns = column_count(2, MacroDepth, Width);
  localparam int unsigned PaddedW = column_lsb(2, MacroDepth, Width, Columns);

  logic [MacroAddrW-1:0] macro_waddr;
  logic [MacroAddrW-1:0] macro_raddr;
  logic [RowW-1:0] write_row;
  logic [RowW-1:0] read_row;
  logic [RowW-1:0] read_row_q;
  logic [PaddedW-1:0] padded_wdata;
  logic [PaddedW-1:0] row_rdata[Rows];

  // address split
  if (Rows > 1) begin : g_rows
    assign macro_waddr = waddr_i[MacroAddrW-1:0];
    assign macro_raddr = raddr_i[MacroAddrW-1:0];
    assign write_row = waddr_i[AddrW-1:MacroAddrW];
    assign read_row = raddr_i[AddrW-1:MacroAddrW];
  end else begin : g_one_row
    assign macro_waddr = MacroAddrW'(waddr_i);
    assign macro_raddr = MacroAddrW'(raddr_i);
    assign write_row = '0;
    assign read_row = '0;
  end

  assign padded_wdata = PaddedW'(wdata_i);

  // every macro keeps its last read word, so the row of the last read picks the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_row_q <= '0;
    end else if (re_i) begin
      read_row_q <= read_row;
    end
  end

  assign rdata_o = row_rdata[read_row_q][Width-1:0];

  // port A writes and port B reads, A_DLY and B_DLY are tied high as the datasheet requires
  `define IW_SRAM_2P_PORTS \
        .A_CLK (clk_i), \
        .A_MEN (write), \
        .A_WEN (1'b1), \
        .A_REN (1'b0), \
        .A_ADDR(macro_waddr), \
        .A_DIN (padded_wdata[Lsb+:ColumnW]), \
        .A_DLY (1'b1), \
        .B_CLK (clk_i), \
        .B_MEN (read), \
        .B_WEN (1'b0), \
        .B_REN (1'b1), \
        .B_ADDR(macro_raddr), \
        .B_DIN ({ColumnW{1'b0}}), \
        .B_DLY (1'b1), \
        .B_DOUT(row_rdata[r][Lsb+:ColumnW])

  // BIST is off and every bit is written
  `define IW_SRAM_2P_MACRO(cell) \
      cell u_macro ( \
        `IW_SRAM_2P_PORTS, \
        .A_BM       ({ColumnW{1'b1}}), \
        .A_BIST_CLK (1'b0), \
        .A_BIST_EN  (1'b0), \
        .A_BIST_MEN (1'b0), \
        .A_BIST_WEN (1'b0), \
        .A_BIST_REN (1'b0), \
        .A_BIST_ADDR({MacroAddrW{1'b0}}), \
        .A_BIST_DIN ({ColumnW{1'b0}}), \
        .A_BIST_BM  ({ColumnW{1'b0}}), \
        .B_BM       ({ColumnW{1'b1}}), \
        .B_BIST_CLK (1'b0), \
        .B_BIST_EN  (1'b0), \
        .B_BIST_MEN (1'b0), \
        .B_BIST_WEN (1'b0), \
        .B_BIST_REN (1'b0), \
        .B_BIST_ADDR({MacroAddrW{1'b0}}), \
        .B_BIST_DIN ({ColumnW{1'b0}}), \
        .B_BIST_BM  ({ColumnW{1'b0}}) \
      );

  // macro tiles
  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic write;
    logic read;

    assign write = we_i && (write_row == RowW'(r));
    assign read  = re_i && (read_row == RowW'(r));

    for (genvar c = 0; c < Columns; c++) begin : g_column
      localparam int unsigned Lsb = column_lsb(2, MacroDepth, Width, c);
      localparam int unsigned ColumnW = column_lsb(2, MacroDepth, Width, c + 1) - Lsb;

      if (MacroDepth == 64 && ColumnW == 22) begin : g_64x22
        RM_IHPSG13_2P_64x22_c2 u_macro (`IW_SRAM_2P_PORTS);
      end else if (MacroDepth == 64 && ColumnW == 32) begin : g_64x32
        RM_IHPSG13_2P_64x32_c2 u_macro (`IW_SRAM_2P_PORTS);
      end else if (MacroDepth == 256 && ColumnW == 8) begin : g_256x8
        `IW_SRAM_2P_MACRO(RM_IHPSG13_2P_256x8_c2_bm_bist)
      end else if (MacroDepth == 256 && ColumnW == 16) begin : g_256x16
        `IW_SRAM_2P_MACRO(RM_IHPSG13_2P_256x16_c2_bm_bist)
      end else if (MacroDepth == 256 && ColumnW == 32) begin : g_256x32
        `IW_SRAM_2P_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist)
      end else if (MacroDepth == 512 && ColumnW == 8) begin : g_512x8
        `IW_SRAM_2P_MACRO(RM_IHPSG13_2P_512x8_c2_bm_bist)
      end else if (MacroDepth == 512 && ColumnW == 16) begin : g_512x16
        `IW_SRAM_2P_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist)
      end else if (MacroDepth == 512 && ColumnW == 32) begin : g_512x32
        `IW_SRAM_2P_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist)
      end else if (MacroDepth == 1024 && ColumnW == 16) begin : g_1024x16
        `IW_SRAM_2P_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist)
      end else if (MacroDepth == 1024 && ColumnW == 32) begin : g_1024x32
        `IW_SRAM_2P_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
      end else begin : g_unknown
        $error("no sg13g2 two-port macro of %0d x %0d", MacroDepth, ColumnW);
      end
    end
  end

  `undef IW_SRAM_2P_MACRO
  `undef IW_SRAM_2P_PORTS

endmodule
