module iw_phase_tb;
  import iw_pkg::*;

  localparam realtime ClkHalf = 6.510ns;
  localparam realtime DriveSkew = 1ns;
  localparam int unsigned ResetClocks = 4;
  // clocks of the internal reset after rst_ni rises, so the third edge is clock 0
  localparam int unsigned ResetSyncClocks = 2;
  localparam int unsigned MaxWrites = 256;

  typedef struct {
    longint clock;
    logic [ApbAddrW-1:0] addr;
    logic [ApbDataW-1:0] data;
  } write_t;

  // clock and dut
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #(ClkHalf) clk_i = ~clk_i;

  logic [AdcLanes-1:0][AdcW-1:0] adc_data = '0;
  logic [ApbAddrW-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbDataW-1:0] pwdata = '0;
  logic [ApbDataW/8-1:0] pstrb = '0;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic tvalid;
  logic [AxisDataW-1:0] tdata;
  logic [AxisUserW-1:0] tuser;
  logic tlast;
  logic irq;

  iw_ofdm_rx u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .adc_data_i     (adc_data),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (3'b000),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(1'b1),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .irq_o          (irq)
  );

  // the multiplexed stream at the synchronizer input
  mux_sample_t sample;

  assign sample = u_dut.u_ddc.sample_o;

  string dir;
  int errors = 0;
  write_t writes[MaxWrites];
  int write_count = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR %s", text);
  endfunction

  task automatic read_writes(input string path);
    int fd;
    longint clock;
    logic [ApbAddrW-1:0] addr;
    logic [ApbDataW-1:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%d %h %h\n", clock, addr, data
    ) == 3) begin
      if (write_count == MaxWrites) $fatal(1, "more than %0d writes", MaxWrites);
      if (write_count > 0 && clock < writes[write_count-1].clock + 2)
        $fatal(1, "write at clock %0d overlaps the one before", clock);
      writes[write_count] = '{clock: clock, addr: addr, data: data};
      write_count++;
    end
    $fclose(fd);
  endtask

  initial begin
    int adc_fd;
    int out_fd;
    int next;
    longint clock;
    longint clocks;
    logic [AdcLanes*AdcW-1:0] word;
    int re_part;
    int im_part;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir= missing");
    read_writes({dir, "/writes.txt"});
    adc_fd = $fopen({dir, "/adc.hex"}, "r");
    if (adc_fd == 0) $fatal(1, "cannot open %s/adc.hex", dir);
    out_fd = $fopen({dir, "/samples.txt"}, "w");
    if (out_fd == 0) $fatal(1, "cannot open %s/samples.txt", dir);
    if ($fscanf(adc_fd, "%d\n", clocks) != 1) $fatal(1, "adc.hex has no clock count");

    // the first adc.hex line is held on the port through reset, which must ignore it
    if ($fscanf(adc_fd, "%h\n", word) != 1) $fatal(1, "adc.hex is empty");
    adc_data = word;
    repeat (ResetClocks) @(posedge clk_i);
    #(DriveSkew);
    rst_ni = 1'b1;

    // clock is the count of the edge just passed; edges -2 and -1 fall in the internal reset
    clock  = -longint'(ResetSyncClocks) - 1;
    next   = 0;
    while (clock < clocks - 1) begin
      @(posedge clk_i);
      clock++;
      #(DriveSkew);

      // inputs sampled at edge clock + 1
      if (clock + 1 >= -1 && clock + 1 < clocks) begin
        if ($fscanf(adc_fd, "%h\n", word) != 1)
          $fatal(1, "adc.hex ends before clock %0d", clock + 1);
        adc_data = word;
      end
      psel    = 1'b0;
      penable = 1'b0;
      if (next < write_count && writes[next].clock == clock + 2) begin
        psel   = 1'b1;
        pwrite = 1'b1;
        paddr  = writes[next].addr;
        pwdata = writes[next].data;
        pstrb  = '1;
      end else if (next < write_count && writes[next].clock == clock + 1) begin
        psel    = 1'b1;
        penable = 1'b1;
      end

      // outputs in clock + 1
      @(negedge clk_i);
      if (penable) begin
        if (pready !== 1'b1 || pslverr !== 1'b0)
          fail($sformatf(
               "write %03h in clock %0d: pready %b pslverr %b", paddr, clock + 1, pready, pslverr));
        $fwrite(out_fd, "write %0d %03h %08h\n", clock + 1, paddr, pwdata);
        next++;
      end
      re_part = int'(sample.data.re);
      im_part = int'(sample.data.im);
      if (sample.valid === 1'b1)
        $fwrite(out_fd, "sample %0d %0d %0d %0d\n", clock + 1, sample.carrier, re_part, im_part);
      else if (sample.valid !== 1'b0)
        fail($sformatf("sample valid unknown in clock %0d", clock + 1));
    end

    if (next != write_count) fail($sformatf("%0d of %0d writes made", next, write_count));
    $fclose(out_fd);
    $fclose(adc_fd);
    if (errors == 0) $display("RESULT tb phase PASS");
    else $display("RESULT tb phase FAIL %0d errors", errors);
    $finish;
  end

endmodule
