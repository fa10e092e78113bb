module iw_sram_check_1p #(
    parameter  int unsigned Depth  = 1024,
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Cycles = 20000,
    localparam int unsigned AddrW  = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  logic req;
  logic we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;
  logic [Width-1:0] model_mem[Depth];
  logic [Width-1:0] model_rdata;
  logic model_valid;
  int cycle;

  iw_ram_1p #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  // stimulus: fill every word, then random requests
  always_ff @(negedge clk_i) begin
    if (!rst_ni) begin
      req   <= 1'b0;
      we    <= 1'b0;
      addr  <= '0;
      wdata <= '0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      wdata <= random_word();
      if (cycle < int'(Depth)) begin
        req  <= 1'b1;
        we   <= 1'b1;
        addr <= AddrW'(cycle);
      end else if (cycle < int'(Depth + Cycles)) begin
        req  <= ($urandom_range(3) != 0);
        we   <= ($urandom_range(2) == 0);
        addr <= AddrW'($urandom_range(Depth - 1));
      end else begin
        req <= 1'b0;
      end
    end
  end

  // model of the wrapper contract: one-clock read, output held between reads
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_valid <= 1'b0;
    end else if (req) begin
      if (we) begin
        model_mem[addr] <= wdata;
      end else begin
        model_rdata <= model_mem[addr];
        model_valid <= 1'b1;
      end
    end
  end

  always_ff @(negedge clk_i) begin
    if (!rst_ni) begin
      errors_o <= 0;
      checks_o <= 0;
    end else if (model_valid) begin
      checks_o <= checks_o + 1;
      if (rdata !== model_rdata) begin
        errors_o <= errors_o + 1;
        if (errors_o < 5) begin
          $display("ERROR 1p %0dx%0d cycle %0d: read %h, expected %h", Depth, Width, cycle, rdata,
                   model_rdata);
        end
      end
    end
  end

  assign done_o = cycle >= int'(Depth + Cycles + 2);

endmodule
