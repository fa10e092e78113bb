`timescale 1ns / 10ps

module iw_gate_eq_tb;
  import iw_pkg::*;

  re_t re = '0;
  epoch_t [NumCarriers-1:0] epoch = '0;
  logic tready = 1'b1;

  logic tvalid;
  logic [AxisDataW-1:0] tdata;
  logic [AxisUserW-1:0] tuser;
  logic tlast;
  logic [NumCarriers-1:0] admit;
  logic [NumCarriers-1:0] drop;
  logic [NumCarriers-1:0] delivered;

  logic [$bits({tvalid, tdata, tuser, tlast, admit, drop, delivered})-1:0] sum = '0;

  `include "iw_gate_x.svh"

  iw_eq dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .re_i           (re),
      .epoch_i        (epoch),
      .gap_set_i      ('0),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .admit_o        (admit),
      .drop_o         (drop),
      .delivered_o    (delivered)
  );

  // control outputs; tdata and tuser are data, qualified by tvalid
  task automatic check_controls(input int unsigned clock);
    check("m_axis_tvalid_o", $isunknown(tvalid), clock);
    check("m_axis_tlast_o", $isunknown(tlast), clock);
    check("admit_o", $isunknown(admit), clock);
    check("drop_o", $isunknown(drop), clock);
    check("delivered_o", $isunknown(delivered), clock);
  endtask

  task automatic fold_outputs();
    sum = {sum[$high(sum)-1:0], sum[$high(sum)]} ^
        {tvalid, tdata, tuser, tlast, admit, drop, delivered};
  endtask

  // resource elements and stalls
  task automatic drive_random();
    re = {($bits(re_t) + 31) / 32{$urandom}};
    tready = 1'($urandom);
  endtask

  initial run("gate-x-eq");
endmodule
