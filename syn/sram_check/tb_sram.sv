module tb_sram;

  localparam int unsigned NumChecks = 13;
  localparam int unsigned Watchdog = 200000;

  logic clk;
  logic rst_n;
  logic [NumChecks-1:0] done;
  int errors[NumChecks];
  int checks[NumChecks];
  string names[NumChecks] = '{
      "1p 8192x64",
      "1p 1024x64",
      "1p 1024x32",
      "1p 300x100",
      "2p 4096x32",
      "2p 1024x32",
      "2p 512x40",
      "2p 256x40",
      "2p 128x40",
      "2p 2000x20",
      "2p 64x100",
      "1p 64x40 flops",
      "2p 80x32 flops"
  };

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // shapes in the units, then shapes that exercise padding, odd rows and the 64-word macros
  iw_sram_check_1p #(
      .Depth(8192),
      .Width(64)
  ) u_check_0 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );
  iw_sram_check_1p #(
      .Depth(1024),
      .Width(64)
  ) u_check_1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );
  iw_sram_check_1p #(
      .Depth(1024),
      .Width(32)
  ) u_check_2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[2]),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );
  iw_sram_check_1p #(
      .Depth(300),
      .Width(100)
  ) u_check_3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[3]),
      .errors_o(errors[3]),
      .checks_o(checks[3])
  );
  iw_sram_check_2p #(
      .Depth(4096),
      .Width(32)
  ) u_check_4 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[4]),
      .errors_o(errors[4]),
      .checks_o(checks[4])
  );
  iw_sram_check_2p #(
      .Depth(1024),
      .Width(32)
  ) u_check_5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[5]),
      .errors_o(errors[5]),
      .checks_o(checks[5])
  );
  iw_sram_check_2p #(
      .Depth(512),
      .Width(40)
  ) u_check_6 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[6]),
      .errors_o(errors[6]),
      .checks_o(checks[6])
  );
  iw_sram_check_2p #(
      .Depth(256),
      .Width(40)
  ) u_check_7 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[7]),
      .errors_o(errors[7]),
      .checks_o(checks[7])
  );
  iw_sram_check_2p #(
      .Depth(128),
      .Width(40)
  ) u_check_8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[8]),
      .errors_o(errors[8]),
      .checks_o(checks[8])
  );
  iw_sram_check_2p #(
      .Depth(2000),
      .Width(20)
  ) u_check_9 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[9]),
      .errors_o(errors[9]),
      .checks_o(checks[9])
  );
  iw_sram_check_2p #(
      .Depth(64),
      .Width(100)
  ) u_check_10 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[10]),
      .errors_o(errors[10]),
      .checks_o(checks[10])
  );
  iw_sram_check_1p #(
      .Depth(64),
      .Width(40)
  ) u_check_11 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[11]),
      .errors_o(errors[11]),
      .checks_o(checks[11])
  );
  iw_sram_check_2p #(
      .Depth(80),
      .Width(32)
  ) u_check_12 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[12]),
      .errors_o(errors[12]),
      .checks_o(checks[12])
  );

  initial begin
    int failed = 0;
    fork
      wait (rst_n && &done);
      begin
        repeat (Watchdog) @(posedge clk);
        $display("RESULT sram-check FAIL watchdog after %0d cycles", Watchdog);
        $fatal(1);
      end
    join_any
    for (int i = 0; i < NumChecks; i++) begin
      $display("MEASURED sram %s: %0d cycles compared, %0d mismatches", names[i], checks[i],
               errors[i]);
      if (errors[i] != 0 || checks[i] < 1000) begin
        failed++;
      end
    end
    if (failed != 0) begin
      $display("RESULT sram-check FAIL %0d of %0d shapes", failed, NumChecks);
      $fatal(1);
    end
    $display("RESULT sram-check PASS %0d shapes", NumChecks);
    $finish;
  end

endmodule
