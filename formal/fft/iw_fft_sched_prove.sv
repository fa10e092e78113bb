module iw_fft_sched_prove
  import iw_pkg::*;
#(
    parameter  int unsigned FftLen   = 16,
    // symbol starts of a carrier are a symbol with its eighth-length prefix apart, a load of 8/9
    parameter  int unsigned MinSpace = (9 * FftLen + 1) / 2,
    localparam int unsigned Carriers = NumCarriers,
    localparam int unsigned Buffers  = 2 * Carriers,
    localparam int unsigned AddrW    = $clog2(FftLen),
    localparam int unsigned BufW     = $clog2(Buffers),
    localparam int unsigned SpaceW   = $clog2(8 * FftLen)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  valid_i,
    input tag_t                  tag_i,
    input epoch_t [Carriers-1:0] epoch_i,
    input logic   [Carriers-1:0] restart_i
);

  `include "iw_assert.svh"


  // reset in the first clock only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  assume property (@(posedge clk_i) rst_ni == started_q);

  // fields that only ride along are held at zero, so their registers drop out of the model
  tag_t tag;

  always_comb begin
    tag = tag_i;
    tag.frame = '0;
    tag.data_index = '0;
    tag.win_offset = '0;
    tag.bin_shift = '0;
  end

  // slot rule
  logic [1:0] slot_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end
  assume property (@(posedge clk_i) !valid_i || tag.carrier == slot_q);

  // epochs change only with a restart
  epoch_t [Carriers-1:0] epoch_q;
  always_ff @(posedge clk_i) begin
    epoch_q <= epoch_i;
  end
  for (genvar c = 0; c < Carriers; c++) begin : g_epoch
    assume property (@(posedge clk_i) !rst_ni || restart_i[c] || epoch_i[c] == epoch_q[c]);
  end

  // framer: whole symbols in consecutive slots, cut only by a restart
  logic current;
  logic [Carriers-1:0] inside_q;
  logic [Carriers-1:0][AddrW-1:0] count_q;
  logic [Carriers-1:0][SpaceW-1:0] space_q;

  assign current = valid_i && (tag.epoch == epoch_i[tag.carrier]) && !restart_i[tag.carrier];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= '0;
      count_q  <= '0;
      space_q  <= {Carriers{SpaceW'(MinSpace)}};
    end else begin
      for (int c = 0; c < Carriers; c++) begin
        if (32'(space_q[c]) < MinSpace) begin
          space_q[c] <= space_q[c] + 1'b1;
        end
        if (restart_i[c]) begin
          inside_q[c] <= 1'b0;
        end else if (current && 32'(tag.carrier) == c) begin
          if (tag.first) begin
            space_q[c] <= SpaceW'(1);
          end
          inside_q[c] <= (tag.first || inside_q[c]) && !tag.last;
          count_q[c]  <= tag.first ? AddrW'(1) : count_q[c] + 1'b1;
        end
      end
    end
  end

  logic [Carriers-1:0] slot_ok;
  always_comb begin
    for (int c = 0; c < Carriers; c++) begin
      slot_ok[c] = 1'b1;
      if (current && 32'(tag.carrier) == c) begin
        if (tag.first) begin
          slot_ok[c] = !inside_q[c] && (32'(space_q[c]) >= MinSpace) && !tag.last;
        end else begin
          slot_ok[c] = inside_q[c] && (tag.last == (count_q[c] == AddrW'(FftLen - 1)));
        end
      end
      // no gap inside a symbol
      if (inside_q[c] && 32'(slot_q) == c && !restart_i[c]) begin
        slot_ok[c] = slot_ok[c] && current && 32'(tag.carrier) == c;
      end
    end
  end
  assume property (@(posedge clk_i) !rst_ni || slot_ok == '1);

  // design under proof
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
      .valid_i      (valid_i),
      .tag_i        (tag),
      .epoch_i      (epoch_i),
      .restart_i    (restart_i),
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
      .restart_i    (restart_i),
      .complete_i   (complete),
      .read_first_i (read_first),
      .read_buffer_i(read_buffer),
      .drop_i       (drop)
  );

  // every carrier reaches the transform
  for (genvar c = 0; c < Carriers; c++) begin : g_cover
    cover property (@(posedge clk_i) rst_ni && read_first && read_buffer == BufW'(2 * c));
  end

endmodule
