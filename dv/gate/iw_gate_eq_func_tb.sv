`timescale 1ns / 10ps

module iw_gate_eq_func_tb;
  import iw_pkg::*;

  localparam int unsigned ResetClocks = 8;
  localparam int unsigned StimFields = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  re_t re = '0;
  epoch_t [NumCarriers-1:0] epoch = '0;
  logic [NumCarriers-1:0] gap_set = '0;
  logic tready = 1'b0;

  logic tvalid;
  logic [AxisDataW-1:0] tdata;
  logic [AxisUserW-1:0] tuser;
  logic tlast;
  logic [NumCarriers-1:0] admit;
  logic [NumCarriers-1:0] drop;
  logic [NumCarriers-1:0] delivered;

  always #6.51 clk = ~clk;

  iw_eq dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .re_i           (re),
      .epoch_i        (epoch),
      .gap_set_i      (gap_set),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .admit_o        (admit),
      .drop_o         (drop),
      .delivered_o    (delivered)
  );

  initial begin
    string stim_path;
    string trace_path;
    int stim;
    int trace;
    int code;
    int clock;
    int valid;
    int carrier;
    int re_epoch;
    int first;
    int last;
    int frame;
    int data_index;
    int v;
    int pilot;
    int y_re;
    int y_im;
    int h_re;
    int h_im;
    logic [NoiseW-1:0] noise;
    int gap_mask;
    int ready;
    int port_epoch[NumCarriers];

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("trace=%s", trace_path)) begin
      $display("RESULT tb FAIL missing +stim or +trace");
      $fatal(1);
    end
    stim  = $fopen(stim_path, "r");
    trace = $fopen(trace_path, "w");
    if (stim == 0 || trace == 0) begin
      $display("RESULT tb FAIL cannot open %s or %s", stim_path, trace_path);
      $fatal(1);
    end

    repeat (ResetClocks) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // one stimulus line per clock; outputs are written just before the edge that samples them
    clock = 0;
    forever begin
      code = $fscanf(
          stim,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %h %d %d %d %d %d %d\n",
          valid,
          carrier,
          re_epoch,
          first,
          last,
          frame,
          data_index,
          v,
          pilot,
          y_re,
          y_im,
          h_re,
          h_im,
          noise,
          gap_mask,
          ready,
          port_epoch[0],
          port_epoch[1],
          port_epoch[2],
          port_epoch[3]
      );
      if (code != StimFields) break;

      re = '0;
      re.valid = valid[0];
      re.tag.carrier = carrier_t'(carrier);
      re.tag.epoch = epoch_t'(re_epoch);
      re.tag.kind = SymD;
      re.tag.frame = FrameW'(frame);
      re.tag.data_index = DataIdxW'(data_index);
      re.tag.first = first[0];
      re.tag.last = last[0];
      re.v = VW'(v);
      re.pilot = pilot[0];
      re.y.re = SampleW'(y_re);
      re.y.im = SampleW'(y_im);
      re.h.re = SampleW'(h_re);
      re.h.im = SampleW'(h_im);
      re.noise_var = noise;
      gap_set = NumCarriers'(gap_mask);
      tready = ready[0];
      for (int c = 0; c < NumCarriers; c++) epoch[c] = epoch_t'(port_epoch[c]);

      #5;
      $fdisplay(trace, "%0d %b %b %h %h %b %b %b %b", clock, tready, tvalid, tdata, tuser, tlast,
                admit, drop, delivered);
      clock++;
      @(negedge clk);
    end

    if (!$feof(stim)) begin
      $display("RESULT tb FAIL unparsed stimulus line after clock %0d", clock);
      $fatal(1);
    end
    $fclose(trace);
    $display("iw_gate_eq_func_tb ran %0d clocks", clock);
    $finish;
  end

endmodule
