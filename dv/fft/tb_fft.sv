module tb_fft;
  import iw_pkg::*;

  logic clk;
  logic rst_n;
  sym_sample_t sym;
  bin_shift_t [NumCarriers-1:0] bin_shift;
  logic [NumCarriers-1:0] restart;
  epoch_t [NumCarriers-1:0] epoch;
  bin_t bin_out;
  logic [NumCarriers-1:0] drop;
  logic [NumCarriers-1:0] drop_data;

  iw_fft u_dut (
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

  initial clk = 1'b0;
  always #5 clk = !clk;

  string stim_path;
  string out_path;
  int stim;
  int out;
  longint cycle;
  longint watchdog;

  // log every bin and drop with the clock in which it is on the port
  always @(posedge clk) begin
    if (rst_n && bin_out.valid) begin
      $fwrite(out, "B %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle,
              int'(bin_out.tag.carrier), int'(bin_out.tag.epoch), int'(bin_out.tag.kind),
              int'(bin_out.tag.frame), int'(bin_out.tag.data_index), int'($signed
              (bin_out.tag.win_offset)), int'($signed(bin_out.tag.bin_shift)),
              int'(bin_out.tag.first), int'(bin_out.tag.last), int'($signed(bin_out.v)),
              int'($signed(bin_out.data.re)), int'($signed(bin_out.data.im)));
    end
    if (rst_n && (drop != '0 || drop_data != '0)) begin
      for (int c = 0; c < NumCarriers; c++) begin
        if (drop[c] || drop_data[c]) begin
          $fwrite(out, "D %0d %0d %0d %0d\n", cycle, c, drop[c], drop_data[c]);
        end
      end
    end
  end

  initial begin
    string op;
    longint at;
    int code;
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

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $display("RESULT tb_fft FAIL missing +stim or +out");
      $fatal(1);
    end
    if (!$value$plusargs("watchdog=%d", watchdog)) begin
      watchdog = 2_000_000;
    end
    stim = $fopen(stim_path, "r");
    out  = $fopen(out_path, "w");
    if (stim == 0 || out == 0) begin
      $display("RESULT tb_fft FAIL cannot open %s or %s", stim_path, out_path);
      $fatal(1);
    end

    rst_n = 1'b0;
    sym = '0;
    bin_shift = '0;
    restart = '0;
    epoch = '0;
    cycle = 0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // one event line per port change, sorted by clock
    done = 1'b0;
    code = $fscanf(stim, "%s %d", op, at);
    while (!done) begin
      @(negedge clk);
      cycle++;
      sym.valid = 1'b0;
      restart   = '0;
      while (code == 2 && at == cycle) begin
        case (op)
          "I": begin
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
          "R": begin
            code = $fscanf(stim, "%d %d", carrier, new_epoch);
            restart[carrier] = 1'b1;
            epoch[carrier] = epoch_t'(new_epoch);
          end
          "S": begin
            code = $fscanf(stim, "%d %d", carrier, shift_value);
            bin_shift[carrier] = bin_shift_t'(shift_value);
          end
          "E": begin
            done = 1'b1;
          end
          default: begin
            $display("RESULT tb_fft FAIL unparsed stimulus line %s", op);
            $fatal(1);
          end
        endcase
        code = $fscanf(stim, "%s %d", op, at);
      end
      if (!done && (code != 2 || at < cycle)) begin
        $display("RESULT tb_fft FAIL stimulus out of order or unreadable at clock %0d", cycle);
        $fatal(1);
      end
      if (cycle > watchdog) begin
        $display("RESULT tb_fft FAIL watchdog at clock %0d", cycle);
        $fatal(1);
      end
    end
    @(posedge clk);
    $fclose(out);
    $display("tb_fft ran %0d clocks", cycle);
    $finish;
  end

endmodule
