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
      end else if (check_write) begin
        written_q[check_waddr] <= 1'b1;
      end
    end

    assign unwritten_read = unwritten_mode && check_read && !written_q[check_raddr];

    always @(posedge clk_i) begin
      if (unwritten_read) begin
        poison_q <= poison_step(poison_q);
        if (rst_ni) begin
          if (unwritten_reads_q == 0) begin
            first_address_q <= 64'(check_raddr);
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
