module iw_fft_reorder
  import iw_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         valid_i,
    input  logic                         first_i,
    input  cplx_t                        data_i,
    input  tag_t                         tag_i,
    input  bin_shift_t [NumCarriers-1:0] bin_shift_i,
    output logic                         tag_pop_o,
    output bin_t                         bin_o
);

  `include "iw_assert.svh"

  localparam logic signed [VExtW-1:0] FirstV = -VExtW'(GuardBins);
  localparam logic signed [VExtW-1:0] LastV = VExtW'(NumActive + GuardBins);
  localparam logic [FftLog2-1:0] FirstBin = FftLog2'(FftN - DcIndex - GuardBins);
  localparam logic [FftLog2-1:0] LastPos = FftLog2'(FftN - 1);

  // write side, bit-reversed position
  logic [FftLog2-1:0] pos_next_q;
  logic [FftLog2-1:0] pos;
  logic [FftLog2-1:0] write_addr;
  logic write_bank_q;
  logic write_bank;
  tag_t [1:0] bank_tag_q;
  logic write_done;

  assign pos = (valid_i && first_i) ? '0 : pos_next_q;
  assign write_bank = (valid_i && first_i) ? !write_bank_q : write_bank_q;
  assign write_done = valid_i && (pos == LastPos);
  assign tag_pop_o = valid_i && first_i;

  always_comb begin
    for (int k = 0; k < FftLog2; k++) begin
      write_addr[k] = pos[FftLog2-1-k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_next_q   <= '0;
      write_bank_q <= 1'b1;
      bank_tag_q   <= '0;
    end else begin
      if (valid_i) begin
        pos_next_q <= pos + 1'b1;
      end
      write_bank_q <= write_bank;
      if (valid_i && first_i) begin
        bank_tag_q[write_bank] <= tag_i;
      end
    end
  end

  // read side, v = -4 .. 772 around the latched bin shift
  logic read_q;
  logic read_bank_q;
  logic signed [VExtW-1:0] v_q;
  logic [FftLog2-1:0] read_addr_q;
  bin_shift_t shift_q;
  bin_shift_t shift_now;

  assign shift_now = bin_shift_i[bank_tag_q[write_bank].carrier];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= 1'b0;
      read_bank_q <= 1'b0;
      v_q         <= '0;
      read_addr_q <= '0;
      shift_q     <= '0;
    end else begin
      if (write_done) begin
        read_q      <= 1'b1;
        read_bank_q <= write_bank;
        v_q         <= FirstV;
        read_addr_q <= FirstBin + FftLog2'(shift_now);
        shift_q     <= shift_now;
      end else if (read_q) begin
        read_q      <= (v_q != LastV);
        v_q         <= v_q + 1'b1;
        read_addr_q <= read_addr_q + 1'b1;
      end
    end
  end

  // banks
  cplx_t [1:0] read_data;

  for (genvar k = 0; k < 2; k++) begin : g_bank
    logic write_enable;
    logic read_enable;

    assign write_enable = valid_i && (write_bank == 1'(k));
    assign read_enable  = read_q && (read_bank_q == 1'(k));

    iw_ram_2p #(
        .Depth(FftN),
        .Width($bits(cplx_t))
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (write_enable),
        .waddr_i(write_addr),
        .wdata_i(data_i),
        .re_i   (read_enable),
        .raddr_i(read_addr_q),
        .rdata_o(read_data[k])
    );

    `IW_ASSERT(bank_write_while_read_a, !(write_enable && read_enable))
  end

  // output
  logic meta_valid_q;
  logic meta_bank_q;
  logic signed [VExtW-1:0] meta_v_q;
  bin_shift_t meta_shift_q;
  bin_t bin_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= 1'b0;
      meta_bank_q  <= 1'b0;
      meta_v_q     <= '0;
      meta_shift_q <= '0;
    end else begin
      meta_valid_q <= read_q;
      meta_bank_q  <= read_bank_q;
      meta_v_q     <= v_q;
      meta_shift_q <= shift_q;
    end
  end

  always_comb begin
    bin_d = '0;
    bin_d.valid = meta_valid_q;
    bin_d.tag = bank_tag_q[meta_bank_q];
    bin_d.tag.bin_shift = meta_shift_q;
    bin_d.tag.first = meta_valid_q && (meta_v_q == FirstV);
    bin_d.tag.last = meta_valid_q && (meta_v_q == LastV);
    bin_d.v = meta_v_q;
    bin_d.data = read_data[meta_bank_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_o <= '0;
    end else begin
      bin_o <= bin_d;
    end
  end

  `IW_ASSERT(read_done_before_next_a, !(write_done && read_q))
  `IW_ASSERT(read_bank_stable_a, !(valid_i && first_i && read_q && write_bank == read_bank_q))

endmodule
