`timescale 1ns / 10ps

module iw_gate_top_tb;
  import iw_pkg::*;

  logic [AdcLanes-1:0][AdcW-1:0] adc_data = '0;
  logic [ApbAddrW-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbDataW-1:0] pwdata = '0;
  logic tready = 1'b1;

  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic tvalid;
  logic [AxisDataW-1:0] tdata;
  logic [AxisUserW-1:0] tuser;
  logic tlast;
  logic irq;

  logic [$bits({prdata, pready, pslverr, tvalid, tdata, tuser, tlast, irq})-1:0] sum = '0;

  `include "iw_gate_x.svh"

  iw_ofdm_rx dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .adc_data_i     (adc_data),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        ('1),
      .pprot_i        ('0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .irq_o          (irq)
  );

  // Control outputs. The tags of tuser are checked whenever tvalid is high, and tdata and prdata
  // are data, qualified by tvalid and by pready during a transfer.
  task automatic check_controls(input int unsigned clock);
    check("pready_o", $isunknown(pready), clock);
    check("pslverr_o", $isunknown(pslverr), clock);
    check("m_axis_tvalid_o", $isunknown(tvalid), clock);
    check("m_axis_tlast_o", $isunknown(tlast), clock);
    check("m_axis_tuser_o", tvalid === 1'b1 && $isunknown(tuser), clock);
    check("irq_o", $isunknown(irq), clock);
  endtask

  task automatic fold_outputs();
    sum = {sum[$high(sum)-1:0], sum[$high(sum)]} ^
        {prdata, pready, pslverr, tvalid, tdata, tuser, tlast, irq};
  endtask

  // samples, bus traffic and stalls
  task automatic drive_random();
    adc_data = {AdcLanes{AdcW'($urandom)}};
    paddr = ApbAddrW'($urandom);
    psel = 1'($urandom);
    penable = psel && 1'($urandom);
    pwrite = 1'($urandom);
    pwdata = $urandom;
    tready = 1'($urandom);
  endtask

  initial run("gate-x-top");
endmodule
