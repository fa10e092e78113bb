module iw_fft_sched
  import iw_pkg::*;
#(
    parameter  int unsigned FftLen   = FftN,
    parameter  int unsigned Carriers = NumCarriers,
    localparam int unsigned Buffers  = 2 * Carriers,
    localparam int unsigned AddrW    = $clog2(FftLen),
    localparam int unsigned BufW     = $clog2(Buffers)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  tag_t                  tag_i,
    input  epoch_t [Carriers-1:0] epoch_i,
    input  logic   [Carriers-1:0] restart_i,
    output logic   [ Buffers-1:0] write_o,
    output logic   [   AddrW-1:0] write_addr_o,
    output logic                  read_o,
    output logic   [    BufW-1:0] read_buffer_o,
    output logic   [   AddrW-1:0] read_addr_o,
    output logic                  read_first_o,
    output tag_t                  read_tag_o,
    output logic   [ Buffers-1:0] ready_o,
    output logic   [ Buffers-1:0] complete_o,
    output logic   [Carriers-1:0] drop_o,
    output logic   [Carriers-1:0] drop_data_o
);

  `include "iw_assert.svh"

  typedef enum logic [1:0] {
    BufFree  = 2'd0,
    BufFill  = 2'd1,
    BufReady = 2'd2,
    BufRead  = 2'd3
  } buf_state_e;

  localparam logic [AddrW-1:0] LastAddr = AddrW'(FftLen - 1);

  // accepted input sample
  logic in_valid_q;
  tag_t in_tag_q;
  logic in_accept;

  assign in_accept = valid_i
      && (32'(tag_i.carrier) < Carriers)
      && (tag_i.epoch == epoch_i[tag_i.carrier])
      && !restart_i[tag_i.carrier];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_tag_q   <= '0;
    end else begin
      in_valid_q <= in_accept;
      if (in_accept) begin
        in_tag_q <= tag_i;
      end
    end
  end

  // buffer and carrier state
  buf_state_e [Buffers-1:0] state_q, state_d;
  tag_t [Buffers-1:0] buf_tag_q, buf_tag_d;
  logic [Carriers-1:0] fill_q, fill_d;
  logic [Carriers-1:0] store_q, store_d;
  logic [Carriers-1:0] fill_buffer_q, fill_buffer_d;
  logic [Carriers-1:0][AddrW-1:0] count_q, count_d;
  logic [Carriers-1:0] drop_d, drop_data_d;
  logic [Buffers-1:0][Buffers-1:0] older_q, older_d;
  logic [Buffers-1:0] complete;

  // transform read
  logic read_q, read_d;
  logic [BufW-1:0] read_buffer_q, read_buffer_d;
  logic [AddrW-1:0] read_addr_q, read_addr_d;
  logic read_last;
  logic [Buffers-1:0] ready;
  logic [Buffers-1:0] eligible;
  logic [Buffers-1:0] oldest;
  logic [BufW-1:0] oldest_index;
  logic launch;

  always_comb begin
    for (int b = 0; b < Buffers; b++) begin
      ready[b] = (state_q[b] == BufReady);
      eligible[b] = ready[b] && !restart_i[b/2];
    end
  end

  // oldest eligible buffer, ties already ordered in older_q
  always_comb begin
    oldest = '0;
    oldest_index = '0;
    for (int i = 0; i < Buffers; i++) begin
      logic younger;
      younger = 1'b0;
      for (int j = 0; j < Buffers; j++) begin
        if (j != i && eligible[j] && older_q[j][i]) begin
          younger = 1'b1;
        end
      end
      oldest[i] = eligible[i] && !younger;
    end
    for (int i = Buffers - 1; i >= 0; i--) begin
      if (oldest[i]) begin
        oldest_index = BufW'(i);
      end
    end
  end

  assign read_last = read_q && (read_addr_q == LastAddr);
  assign launch = (!read_q || read_last) && (|eligible);

  always_comb begin
    state_d       = state_q;
    buf_tag_d     = buf_tag_q;
    fill_d        = fill_q;
    store_d       = store_q;
    fill_buffer_d = fill_buffer_q;
    count_d       = count_q;
    drop_d        = '0;
    drop_data_d   = '0;
    complete      = '0;
    write_o       = '0;
    write_addr_o  = '0;
    read_d        = read_q;
    read_buffer_d = read_buffer_q;
    read_addr_d   = read_addr_q;

    // transform read
    if (read_last) begin
      state_d[read_buffer_q] = BufFree;
    end
    if (launch) begin
      read_d = 1'b1;
      read_buffer_d = oldest_index;
      read_addr_d = '0;
      state_d[oldest_index] = BufRead;
    end else if (read_last) begin
      read_d = 1'b0;
      read_addr_d = '0;
    end else if (read_q) begin
      read_addr_d = read_addr_q + 1'b1;
    end

    // symbol write, one carrier per clock at most
    for (int c = 0; c < Carriers; c++) begin
      logic [1:0] own_free;
      logic own_index;
      int unsigned own;
      own = 2 * c + int'(fill_buffer_q[c]);
      own_free = '0;
      own_index = 1'b0;

      if (restart_i[c]) begin
        fill_d[c]  = 1'b0;
        store_d[c] = 1'b0;
        for (int k = 0; k < 2; k++) begin
          if (state_q[2*c+k] == BufFill || state_q[2*c+k] == BufReady) begin
            state_d[2*c+k] = BufFree;
          end
        end
      end else if (in_valid_q && 32'(in_tag_q.carrier) == c) begin
        if (in_tag_q.first) begin
          // a symbol still filling is abandoned and its buffer reused
          for (int k = 0; k < 2; k++) begin
            own_free[k] = (state_q[2*c+k] == BufFree)
                || (fill_q[c] && store_q[c] && fill_buffer_q[c] == 1'(k));
          end
          own_index = !own_free[0];
          if (fill_q[c] && store_q[c]) begin
            state_d[own] = BufFree;
          end
          fill_d[c]  = 1'b1;
          count_d[c] = AddrW'(1);
          store_d[c] = |own_free;
          if (|own_free) begin
            fill_buffer_d[c] = own_index;
            state_d[2*c+int'(own_index)] = BufFill;
            buf_tag_d[2*c+int'(own_index)] = in_tag_q;
            write_o[2*c+int'(own_index)] = 1'b1;
            write_addr_o = '0;
          end
        end else if (fill_q[c]) begin
          if (store_q[c]) begin
            write_o[own] = 1'b1;
            write_addr_o = count_q[c];
          end
          count_d[c] = count_q[c] + 1'b1;
          if (count_q[c] == LastAddr) begin
            fill_d[c] = 1'b0;
            if (in_tag_q.last && store_q[c]) begin
              state_d[own]  = BufReady;
              complete[own] = 1'b1;
            end else if (in_tag_q.last) begin
              drop_d[c] = 1'b1;
              drop_data_d[c] = (in_tag_q.kind == SymD);
            end else if (store_q[c]) begin
              state_d[own] = BufFree;
            end
          end else if (in_tag_q.last) begin
            fill_d[c] = 1'b0;
            if (store_q[c]) begin
              state_d[own] = BufFree;
            end
          end
        end
      end
    end
  end

  // age order, same-clock completions by carrier number
  always_comb begin
    older_d = older_q;
    for (int i = 0; i < Buffers; i++) begin
      if (complete[i]) begin
        for (int j = 0; j < Buffers; j++) begin
          older_d[i][j] = complete[j] && (j > i);
          older_d[j][i] = !complete[j] || (j < i);
        end
        older_d[i][i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= {Buffers{BufFree}};
      buf_tag_q     <= '0;
      fill_q        <= '0;
      store_q       <= '0;
      fill_buffer_q <= '0;
      count_q       <= '0;
      older_q       <= '0;
      read_q        <= 1'b0;
      read_buffer_q <= '0;
      read_addr_q   <= '0;
      drop_o        <= '0;
      drop_data_o   <= '0;
    end else begin
      state_q       <= state_d;
      buf_tag_q     <= buf_tag_d;
      fill_q        <= fill_d;
      store_q       <= store_d;
      fill_buffer_q <= fill_buffer_d;
      count_q       <= count_d;
      older_q       <= older_d;
      read_q        <= read_d;
      read_buffer_q <= read_buffer_d;
      read_addr_q   <= read_addr_d;
      drop_o        <= drop_d;
      drop_data_o   <= drop_data_d;
    end
  end

  assign read_o        = read_q;
  assign read_buffer_o = read_buffer_q;
  assign read_addr_o   = read_addr_q;
  assign read_first_o  = read_q && (read_addr_q == '0);
  assign read_tag_o    = buf_tag_q[read_buffer_q];
  assign ready_o       = ready;
  assign complete_o    = complete;

  // invariants
  logic write_read_clash;
  logic write_foreign;
  logic write_not_filling;
  logic read_not_reading;
  logic multiple_writes;

  always_comb begin
    write_read_clash  = 1'b0;
    write_foreign     = 1'b0;
    write_not_filling = 1'b0;
    for (int b = 0; b < Buffers; b++) begin
      if (write_o[b] && read_q && 32'(read_buffer_q) == b) begin
        write_read_clash = 1'b1;
      end
      if (write_o[b] && (!in_valid_q || 32'(in_tag_q.carrier) != b / 2)) begin
        write_foreign = 1'b1;
      end
      if (write_o[b] && state_q[b] != BufFill && !(in_tag_q.first && state_q[b] == BufFree)) begin
        write_not_filling = 1'b1;
      end
    end
    read_not_reading = read_q && (state_q[read_buffer_q] != BufRead);
    multiple_writes  = ($countones(write_o) > 1);
  end

  `IW_ASSERT(buffer_write_read_a, !write_read_clash)
  `IW_ASSERT(buffer_write_carrier_a, !write_foreign)
  `IW_ASSERT(buffer_write_state_a, !write_not_filling)
  `IW_ASSERT(buffer_read_state_a, !read_not_reading)
  `IW_ASSERT(buffer_single_write_a, !multiple_writes)
  `IW_ASSERT(read_tag_carrier_a, !read_q || 32'(read_tag_o.carrier) == 32'(read_buffer_q) / 2)
  `IW_ASSERT(launch_ready_a, !launch || ready[oldest_index])

  `IW_PROVE(buffer_write_read_p, !write_read_clash)
  `IW_PROVE(buffer_write_carrier_p, !write_foreign)
  `IW_PROVE(buffer_write_state_p, !write_not_filling)
  `IW_PROVE(buffer_read_state_p, !read_not_reading)
  `IW_PROVE(read_tag_carrier_p, !read_q || 32'(read_tag_o.carrier) == 32'(read_buffer_q) / 2)
  `IW_PROVE(launch_ready_p, !launch || ready[oldest_index])

endmodule
