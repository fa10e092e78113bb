module tb_fft_sched;
  import iw_pkg::*;

  localparam int unsigned FftLen = 16;
  localparam int unsigned Carriers = NumCarriers;
  localparam int unsigned Buffers = 2 * Carriers;
  localparam int unsigned AddrW = $clog2(FftLen);
  localparam int unsigned BufW = $clog2(Buffers);
  localparam int unsigned MinSpace = 4 * (FftLen + 1);
  localparam int unsigned Clocks = 400_000;

  logic clk_i;
  logic rst_ni;
  logic valid;
  tag_t tag;
  epoch_t [Carriers-1:0] epoch;
  logic [Carriers-1:0] restart;
  logic [Buffers-1:0] write;
  logic [AddrW-1:0] write_addr;
  logic read;
  logic [BufW-1:0] read_buffer;
  logic [AddrW-1:0] read_addr;
  logic read_first;
  tag_t read_tag;
  logic [Buffers-1:0] ready;
  logic [Buffers-1:0] complete;
  logic [Carriers-1:0] drop;
  logic [Carriers-1:0] drop_data;

  iw_fft_sched #(
      .FftLen  (FftLen),
      .Carriers(Carriers)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid),
      .tag_i        (tag),
      .epoch_i      (epoch),
      .restart_i    (restart),
      .write_o      (write),
      .write_addr_o (write_addr),
      .read_o       (read),
      .read_buffer_o(read_buffer),
      .read_addr_o  (read_addr),
      .read_first_o (read_first),
      .read_tag_o   (read_tag),
      .ready_o      (ready),
      .complete_o   (complete),
      .drop_o       (drop),
      .drop_data_o  (drop_data)
  );

  iw_fft_sched_check #(
      .FftLen  (FftLen),
      .Carriers(Carriers)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .restart_i    (restart),
      .complete_i   (complete),
      .read_first_i (read_first),
      .read_buffer_i(read_buffer),
      .drop_i       (drop)
  );

  initial clk_i = 1'b0;
  always #5 clk_i = !clk_i;

  // counts
  int unsigned completed;
  int unsigned started;
  int unsigned restarts;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      completed <= completed + 32'($countones(complete));
      started   <= started + 32'(read_first);
    end
  end

  initial begin
    logic [Carriers-1:0] busy;
    int unsigned count[Carriers];
    int unsigned space[Carriers];
    int unsigned slot;
    int unsigned gap[Carriers];

    completed = 0;
    started = 0;
    restarts = 0;
    rst_ni = 1'b0;
    valid = 1'b0;
    tag = '0;
    epoch = '0;
    restart = '0;
    busy = '0;
    for (int c = 0; c < Carriers; c++) begin
      count[c] = 0;
      space[c] = MinSpace;
      gap[c]   = 0;
    end
    repeat (3) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    slot   = 0;

    for (int cycle = 0; cycle < Clocks; cycle++) begin
      valid = 1'b0;
      restart = '0;
      tag = '0;

      // rare restarts, mostly in the middle of a symbol
      for (int c = 0; c < Carriers; c++) begin
        if ($urandom_range(6000) == 0) begin
          restart[c] = 1'b1;
          epoch[c] = epoch[c] + 1'b1;
          busy[c] = 1'b0;
          restarts++;
        end
      end

      // the carrier of this slot
      begin
        int c;
        c = int'(slot);
        if (!restart[c]) begin
          if (busy[c]) begin
            valid = 1'b1;
            tag.carrier = carrier_t'(c);
            tag.epoch = epoch[c];
            tag.kind = SymD;
            tag.last = (count[c] == FftLen - 1);
            count[c]++;
            busy[c] = !tag.last;
          end else if (space[c] >= MinSpace + gap[c]) begin
            valid = 1'b1;
            tag.carrier = carrier_t'(c);
            tag.epoch = epoch[c];
            tag.kind = SymD;
            tag.first = 1'b1;
            busy[c] = 1'b1;
            count[c] = 1;
            space[c] = 0;
            // mostly the tightest spacing, sometimes a longer pause
            gap[c] = ($urandom_range(3) == 0) ? 4 * $urandom_range(40) : 0;
          end else if ($urandom_range(7) == 0) begin
            // a stale sample is ignored
            valid = 1'b1;
            tag.carrier = carrier_t'(c);
            tag.epoch = epoch[c] - 1'b1;
            tag.first = $urandom_range(1) == 1;
          end
        end
      end

      @(negedge clk_i);
      for (int c = 0; c < Carriers; c++) begin
        space[c]++;
      end
      slot = (slot + 1) % Carriers;
    end

    $display("MEASURED fft-sched-props symbols_completed %0d", completed);
    $display("MEASURED fft-sched-props symbols_started %0d", started);
    $display("MEASURED fft-sched-props restarts %0d", restarts);
    if (completed < 1000 || started < 1000) begin
      $display("RESULT fft-sched-props FAIL too little traffic");
      $fatal(1);
    end
    $display("RESULT fft-sched-props PASS");
    $finish;
  end

endmodule
