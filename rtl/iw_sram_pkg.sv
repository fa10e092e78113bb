package iw_sram_pkg;

  // deeper one-port macros need 8.8 ns or more for a read at the slow corner, which leaves too
  // little of the 13 ns clock for the logic behind them, so deep arrays are tiled from 1,024 words
  localparam int unsigned MaxMacroDepth = 1024;

  localparam int unsigned NumMacroWidths = 6;
  localparam int unsigned MacroWidths[NumMacroWidths] = '{64, 48, 32, 22, 16, 8};

  // sg13g2_sram shapes up to MaxMacroDepth
  function automatic bit macro_exists(int unsigned ports, int unsigned depth, int unsigned width);
    if (ports == 1) begin
      case (depth)
        64:        return width == 64;
        256:       return width inside {8, 16, 32, 48, 64};
        512, 1024: return width inside {8, 16, 32, 64};
        default:   return 1'b0;
      endcase
    end
    case (depth)
      64:       return width inside {22, 32};
      256, 512: return width inside {8, 16, 32};
      1024:     return width inside {16, 32};
      default:  return 1'b0;
    endcase
  endfunction

  // smallest macro depth that holds the array, else the deepest one
  function automatic int unsigned macro_depth(int unsigned depth);
    int unsigned candidates[4] = '{64, 256, 512, MaxMacroDepth};
    foreach (candidates[i]) begin
      if (candidates[i] >= depth) begin
        return candidates[i];
      end
    end
    return MaxMacroDepth;
  endfunction

  // widest macro that fits the remaining bits, else the narrowest one
  function automatic int unsigned column_width(int unsigned ports, int unsigned depth,
                                               int unsigned remaining);
    int unsigned narrowest = 0;
    foreach (MacroWidths[i]) begin
      if (macro_exists(ports, depth, MacroWidths[i])) begin
        if (MacroWidths[i] <= remaining) begin
          return MacroWidths[i];
        end
        narrowest = MacroWidths[i];
      end
    end
    return narrowest;
  endfunction

  // lsb of column k, or the padded width for k equal to the column count
  function automatic int unsigned column_lsb(int unsigned ports, int unsigned depth,
                                             int unsigned width, int unsigned column);
    int unsigned lsb = 0;
    for (int unsigned k = 0; k < column; k++) begin
      lsb += column_width(ports, depth, width - lsb);
    end
    return lsb;
  endfunction

  function automatic int unsigned column_count(int unsigned ports, int unsigned depth,
                                               int unsigned width);
    int unsigned lsb = 0;
    int unsigned count = 0;
    while (lsb < width) begin
      lsb += column_width(ports, depth, width - lsb);
      count++;
    end
    return count;
  endfunction

endpackage
