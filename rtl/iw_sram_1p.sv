module iw_sram_1p #(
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

  import iw_sram_pkg::*;

  localparam int unsigned MacroDepth = macro_depth(Depth);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned Columns = column_count(1, MacroDepth, Width);
  localparam int unsigned PaddedW = column_lsb(1, MacroDepth, Width, Columns);

  logic [MacroAddrW-1:0] macro_addr;
  logic [RowW-1:0] row;
  logic [RowW-1:0] read_row_q;
  logic read;
  logic [PaddedW-1:0] padded_wdata;
  logic [PaddedW-1:0] row_rdata[Rows];

  // address split
  if (Rows > 1) begin : g_rows
    assign macro_addr = addr_i[MacroAddrW-1:0];
    assign row = addr_i[AddrW-1:MacroAddrW];
  end else begin : g_one_row
    assign macro_addr = MacroAddrW'(addr_i);
    assign row = '0;
  end

  assign padded_wdata = PaddedW'(wdata_i);

  // no write-through, so the output keeps the last read word as the behavioural model does
  assign read = !we_i;

  // every macro keeps its last read word, so the row of the last read picks the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_row_q <= '0;
    end else if (req_i && read) begin
      read_row_q <= row;
    end
  end

  assign rdata_o = row_rdata[read_row_q][Width-1:0];

  // A_DLY is tied high as the datasheet requires, BIST is off and every bit is written
  `define IW_SRAM_1P_MACRO(cell) \
      cell u_macro ( \
        .A_CLK      (clk_i), \
        .A_MEN      (enable), \
        .A_WEN      (we_i), \
        .A_REN      (read), \
        .A_ADDR     (macro_addr), \
        .A_DIN      (padded_wdata[Lsb+:ColumnW]), \
        .A_DLY      (1'b1), \
        .A_DOUT     (row_rdata[r][Lsb+:ColumnW]), \
        .A_BM       ({ColumnW{1'b1}}), \
        .A_BIST_CLK (1'b0), \
        .A_BIST_EN  (1'b0), \
        .A_BIST_MEN (1'b0), \
        .A_BIST_WEN (1'b0), \
        .A_BIST_REN (1'b0), \
        .A_BIST_ADDR({MacroAddrW{1'b0}}), \
        .A_BIST_DIN ({ColumnW{1'b0}}), \
        .A_BIST_BM  ({ColumnW{1'b0}}) \
      );

  // macro tiles
  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic enable;

    assign enable = req_i && (row == RowW'(r));

    for (genvar c = 0; c < Columns; c++) begin : g_column
      localparam int unsigned Lsb = column_lsb(1, MacroDepth, Width, c);
      localparam int unsigned ColumnW = column_lsb(1, MacroDepth, Width, c + 1) - Lsb;

      if (MacroDepth == 64 && ColumnW == 64) begin : g_64x64
        `IW_SRAM_1P_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
      end else if (MacroDepth == 256 && ColumnW == 8) begin : g_256x8
        `IW_SRAM_1P_MACRO(RM_IHPSG13_1P_256x8_c3_bm_bist)
      end else if (MacroDepth == 256 && ColumnW == 16) begin : g_256x16
        `IW_SRAM_1P_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
      end else if (MacroDepth == 256 && ColumnW == 32) begin : g_256x32
        `IW_SRAM_1P_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
      end else if (MacroDepth == 256 && ColumnW == 48) begin : g_256x48
        `IW_SRAM_1P_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist)
      end else if (MacroDepth == 256 && ColumnW == 64) begin : g_256x64
        `IW_SRAM_1P_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
      end else if (MacroDepth == 512 && ColumnW == 8) begin : g_512x8
        `IW_SRAM_1P_MACRO(RM_IHPSG13_1P_512x8_c3_bm_bist)
      end else if (MacroDepth == 512 && ColumnW == 16) begin : g_512x16
        `IW_SRAM_1P_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
      end else if (MacroDepth == 512 && ColumnW == 32) begin : g_512x32
        `IW_SRAM_1P_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
      end else if (MacroDepth == 512 && ColumnW == 64) begin : g_512x64
        `IW_SRAM_1P_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
      end else if (MacroDepth == 1024 && ColumnW == 8) begin : g_1024x8
        `IW_SRAM_1P_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
      end else if (MacroDepth == 1024 && ColumnW == 16) begin : g_1024x16
        `IW_SRAM_1P_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
      end else if (MacroDepth == 1024 && ColumnW == 32) begin : g_1024x32
        `IW_SRAM_1P_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
      end else if (MacroDepth == 1024 && ColumnW == 64) begin : g_1024x64
        `IW_SRAM_1P_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
      end else begin : g_unknown
        $error("no sg13g2 one-port macro of %0d x %0d", MacroDepth, ColumnW);
      end
    end
  end

  `undef IW_SRAM_1P_MACRO

endmodule
