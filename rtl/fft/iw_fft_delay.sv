module iw_fft_delay #(
    parameter int unsigned Len    = 4,
    parameter int unsigned Width  = 38,
    parameter bit          UseRam = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic             first_i,
    input  logic [Width-1:0] data_i,
    output logic             valid_o,
    output logic             first_o,
    output logic [Width-1:0] data_o
);

  `include "iw_assert.svh"

  if (UseRam) begin : g_ram
    localparam int unsigned PtrW = $clog2(Len);
    localparam logic [PtrW-1:0] LastPtr = PtrW'(Len - 1);

    logic [PtrW-1:0] write_ptr_q;
    logic [PtrW-1:0] next_ptr;
    logic [PtrW-1:0] read_ptr;
    logic primed_q;
    logic [Width+1:0] read_word;
    logic read_valid_q;
    logic read_first_q;
    logic [Width-1:0] read_data_q;

    assign next_ptr = (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;

    // the macro read takes most of a clock, so its word is registered once more
    // and the ram is read one place further ahead to keep the delay at Len
    assign read_ptr = (next_ptr == LastPtr) ? '0 : next_ptr + 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q <= '0;
        primed_q    <= 1'b0;
      end else begin
        write_ptr_q <= next_ptr;
        if (write_ptr_q == LastPtr) begin
          primed_q <= 1'b1;
        end
      end
    end

    iw_ram_2p #(
        .Depth(Len),
        .Width(Width + 2)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (1'b1),
        .waddr_i(write_ptr_q),
        .wdata_i({valid_i, first_i, data_i}),
        .re_i   (1'b1),
        .raddr_i(read_ptr),
        .rdata_o(read_word)
    );

    // read register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_valid_q <= 1'b0;
        read_first_q <= 1'b0;
      end else begin
        read_valid_q <= read_word[Width+1];
        read_first_q <= read_word[Width];
      end
    end

    always_ff @(posedge clk_i) begin
      read_data_q <= read_word[Width-1:0];
    end

    // the ram holds no flags worth reading until every word has been written once
    assign valid_o = primed_q && read_valid_q;
    assign first_o = primed_q && read_first_q;
    assign data_o  = read_data_q;

    `IW_ASSERT(ram_length_a, Len >= 3)
  end else begin : g_flop
    logic [  Len-1:0] valid_q;
    logic [  Len-1:0] first_q;
    logic [Width-1:0] data_q  [Len];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
        first_q <= '0;
      end else begin
        valid_q[0] <= valid_i;
        first_q[0] <= first_i;
        for (int k = 1; k < Len; k++) begin
          valid_q[k] <= valid_q[k-1];
          first_q[k] <= first_q[k-1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      data_q[0] <= data_i;
      for (int k = 1; k < Len; k++) begin
        data_q[k] <= data_q[k-1];
      end
    end

    assign valid_o = valid_q[Len-1];
    assign first_o = first_q[Len-1];
    assign data_o  = data_q[Len-1];
  end

endmodule
