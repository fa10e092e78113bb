`timescale 1ns / 10ps

module iw_gate_fft_func_tb;
  import iw_pkg::*;

  localparam int unsigned ResetClocks = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  sym_sample_t sym = '0;
  bin_shift_t [NumCarriers-1:0] bin_shift = '0;
  logic [NumCarriers-1:0] restart = '0;
  epoch_t [NumCarriers-1:0] epoch = '0;

  bin_t bin_out;
  logic [NumCarriers-1:0] drop;
  logic [NumCarriers-1:0] drop_data;

  always #6.51 clk = ~clk;

  iw_fft dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .sym_i      (sym),
      .bin_shift_i(bin_shift),
      .restart_i  (restart),
      .epoch_i    (epoch),
      .bin_o      (bin_out),
      .drop_o     (drop),
      .drop_data_o(drop_data)
  );

  // The event lines of the iw_fft unit test, one per port change, sorted by clock. The operation is
  // read as a character code, because Icarus does not take a string in a case statement.
  initial begin
    string stim_path;
    string trace_path;
    logic [7:0] op;
    int stim;
    int trace;
    int code;
    int clock;
    int at;
    int carrier;
    int is_first;
    int is_last;
    int sym_kind;
    int new_epoch;
    int frame;
    int symbol_index;
    int win_offset;
    int re_value;
    int im_value;
    int shift_value;
    bit done;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("trace=%s", trace_path)) begin
      $display("RESULT tb FAIL missing +stim or +trace");
      $fatal(1);
    end
    stim  = $fopen(stim_path, "r");
    trace = $fopen(trace_path, "w");
    if (stim == 0 || trace == 0) begin
      $display("RESULT tb FAIL cannot open %s or %s", stim_path, trace_path);
      $fatal(1);
    end

    repeat (ResetClocks) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    done  = 1'b0;
    clock = 0;
    code  = $fscanf(stim, " %c %d", op, at);
    while (!done) begin
      sym.valid = 1'b0;
      restart   = '0;
      while (code == 2 && at == clock) begin
        case (op)
          8'h49: begin
            code = $fscanf(
                stim,
                "%d %d %d %d %d %d %d %d %d %d",
                carrier,
                is_first,
                is_last,
                sym_kind,
                new_epoch,
                frame,
                symbol_index,
                win_offset,
                re_value,
                im_value
            );
            if (code != 10) begin
              $display("RESULT tb FAIL unparsed sample line at clock %0d", clock);
              $fatal(1);
            end
            sym.valid = 1'b1;
            sym.tag = '0;
            sym.tag.carrier = carrier_t'(carrier);
            sym.tag.first = is_first[0];
            sym.tag.last = is_last[0];
            sym.tag.kind = (sym_kind == 0) ? SymS : (sym_kind == 1) ? SymR : SymD;
            sym.tag.epoch = epoch_t'(new_epoch);
            sym.tag.frame = FrameW'(frame);
            sym.tag.data_index = DataIdxW'(symbol_index);
            sym.tag.win_offset = WinOffW'(win_offset);
            sym.data.re = SampleW'(re_value);
            sym.data.im = SampleW'(im_value);
          end
          8'h52: begin
            code = $fscanf(stim, "%d %d", carrier, new_epoch);
            if (code != 2) begin
              $display("RESULT tb FAIL unparsed restart line at clock %0d", clock);
              $fatal(1);
            end
            restart[carrier] = 1'b1;
            epoch[carrier]   = epoch_t'(new_epoch);
          end
          8'h53: begin
            code = $fscanf(stim, "%d %d", carrier, shift_value);
            if (code != 2) begin
              $display("RESULT tb FAIL unparsed shift line at clock %0d", clock);
              $fatal(1);
            end
            bin_shift[carrier] = bin_shift_t'(shift_value);
          end
          8'h45: done = 1'b1;
          default: begin
            $display("RESULT tb FAIL unparsed stimulus line %c", op);
            $fatal(1);
          end
        endcase
        code = $fscanf(stim, " %c %d", op, at);
      end
      if (!done && (code != 2 || at < clock)) begin
        $display("RESULT tb FAIL stimulus out of order or unreadable at clock %0d", clock);
        $fatal(1);
      end

      #5;
      // bin_o is written whole, because Verilator 5.052 wrote the signed field v with the bit
      // above it (tag.last) when the field was written alone
      $fdisplay(trace, "%0d %b %h %b %b", clock, bin_out.valid, bin_out, drop, drop_data);
      clock++;
      @(negedge clk);
    end

    $fclose(trace);
    $display("iw_gate_fft_func_tb ran %0d clocks", clock);
    $finish;
  end

endmodule
