module tb_ram_unwritten;

  // a depth that is no power of two and a width of more than one poison word
  localparam int unsigned Depth = 12;
  localparam int unsigned Width = 70;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned Clocks = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic one_req;
  logic one_we;
  logic [AddrW-1:0] one_addr;
  logic [Width-1:0] one_wdata;
  logic [Width-1:0] one_rdata;

  logic two_we;
  logic [AddrW-1:0] two_waddr;
  logic [Width-1:0] two_wdata;
  logic two_re;
  logic [AddrW-1:0] two_raddr;
  logic [Width-1:0] two_rdata;

  iw_ram_1p #(
      .Depth(Depth),
      .Width(Width)
  ) u_one (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (one_req),
      .we_i   (one_we),
      .addr_i (one_addr),
      .wdata_i(one_wdata),
      .rdata_o(one_rdata)
  );

  iw_ram_2p #(
      .Depth(Depth),
      .Width(Width)
  ) u_two (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .we_i   (two_we),
      .waddr_i(two_waddr),
      .wdata_i(two_wdata),
      .re_i   (two_re),
      .raddr_i(two_raddr),
      .rdata_o(two_rdata)
  );

  // model of each ram: stored word, whether it is known, whether it counts as written
  typedef struct {
    logic [Width-1:0] stored[Depth];
    bit known[Depth];
    bit written[Depth];
    bit pending;
    bit pending_poison;
    bit pending_known;
    logic [Width-1:0] pending_word;
    longint unsigned reads;
    longint unsigned poisoned;
    longint unsigned stale;
    longint unsigned counted;
    int errors;
  } model_t;

  model_t one;
  model_t two;
  bit mode;

  function automatic logic [Width-1:0] random_word();
    return {$urandom(), $urandom(), $urandom()};
  endfunction

  function automatic void model_reset(ref model_t m);
    for (int a = 0; a < Depth; a++) begin
      m.written[a] = 1'b0;
    end
  endfunction

  function automatic void model_write(ref model_t m, input int a, input logic [Width-1:0] word,
                                      input bit in_reset);
    m.stored[a] = word;
    m.known[a]  = 1'b1;
    if (!in_reset) begin
      m.written[a] = 1'b1;
    end
  endfunction

  function automatic void model_read(ref model_t m, input int a, input bit in_reset);
    m.pending = 1'b1;
    m.pending_poison = mode && !m.written[a];
    m.pending_known = m.known[a];
    m.pending_word = m.stored[a];
    m.reads++;
    if (m.pending_poison) begin
      m.poisoned++;
      if (m.known[a]) begin
        m.stale++;
      end
      if (!in_reset) begin
        m.counted++;
      end
    end
  endfunction

  // read data of the last clock's read, against the model
  function automatic void model_check(ref model_t m, input string name,
                                      input logic [Width-1:0] rdata);
    if (!m.pending) begin
      return;
    end
    m.pending = 1'b0;
    if (m.pending_poison) begin
      if (m.pending_known && rdata == m.pending_word) begin
        m.errors++;
        $display("ERROR %s: unwritten word read as its stored data %h", name, rdata);
      end
    end else if (m.pending_known && rdata !== m.pending_word) begin
      m.errors++;
      $display("ERROR %s: read %h, stored %h", name, rdata, m.pending_word);
    end
  endfunction

  // inputs change on the falling edge, so each rising edge sees them settled
  task automatic step(input bit in_reset);
    int a;
    int b;

    one_req = ($urandom_range(0, 3) != 0);
    one_we = $urandom_range(0, 1);
    one_addr = AddrW'($urandom_range(0, Depth - 1));
    one_wdata = random_word();
    if (one_req && one_we) begin
      model_write(one, int'(one_addr), one_wdata, in_reset);
    end else if (one_req) begin
      model_read(one, int'(one_addr), in_reset);
    end

    // the two ports never meet on one address
    a = $urandom_range(0, Depth - 1);
    b = (a + $urandom_range(1, Depth - 1)) % Depth;
    two_we = $urandom_range(0, 1);
    two_re = ($urandom_range(0, 2) != 0);
    two_waddr = AddrW'(a);
    two_raddr = AddrW'(b);
    two_wdata = random_word();
    if (two_re) begin
      model_read(two, b, in_reset);
    end
    if (two_we) begin
      model_write(two, a, two_wdata, in_reset);
    end

    @(posedge clk);
    @(negedge clk);
    model_check(one, "iw_ram_1p", one_rdata);
    model_check(two, "iw_ram_2p", two_rdata);
  endtask

  initial begin
    one_req = 1'b0;
    one_we = 1'b0;
    two_we = 1'b0;
    two_re = 1'b0;
    mode = $test$plusargs("iw_ram_unwritten");
    for (int a = 0; a < Depth; a++) begin
      one.known[a] = 1'b0;
      two.known[a] = 1'b0;
    end
    model_reset(one);
    model_reset(two);

    // writes and reads in the reset clocks, then traffic with a second reset in the middle
    @(negedge clk);
    for (int i = 0; i < 8; i++) begin
      step(1'b1);
    end
    rst_n = 1'b1;
    for (int i = 0; i < Clocks; i++) begin
      if (i == Clocks / 2) begin
        rst_n = 1'b0;
        model_reset(one);
        model_reset(two);
        for (int j = 0; j < 4; j++) begin
          step(1'b1);
        end
        rst_n = 1'b1;
      end
      step(1'b0);
    end

    // counts of the wrappers against the model's
    if (mode && (u_one.g_flop.unwritten_reads_q != one.counted ||
                 u_two.g_flop.unwritten_reads_q != two.counted)) begin
      one.errors++;
      $display("ERROR counts %0d and %0d, expected %0d and %0d", u_one.g_flop.unwritten_reads_q,
               u_two.g_flop.unwritten_reads_q, one.counted, two.counted);
    end

    // the run must have read stale words and words in reset
    if (mode && (one.stale == 0 || two.stale == 0 || one.counted == one.poisoned ||
                 two.counted == two.poisoned)) begin
      one.errors++;
      $display("ERROR the sequence read no stale word or no word in reset");
    end
    $display("MEASURED ram-unwritten-tb mode %0d reads %0d and %0d, unwritten %0d and %0d", mode,
             one.reads, two.reads, one.poisoned, two.poisoned);
    $display("MEASURED ram-unwritten-tb stale %0d and %0d, counted %0d and %0d", one.stale,
             two.stale, one.counted, two.counted);
    if (one.errors + two.errors == 0) begin
      $display("RESULT ram-unwritten-tb PASS");
    end else begin
      $display("RESULT ram-unwritten-tb FAIL (%0d errors)", one.errors + two.errors);
    end
    $finish;
  end

endmodule
