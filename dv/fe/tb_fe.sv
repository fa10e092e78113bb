module tb_fe;
  import iw_pkg::*;

  logic                                     clk;
  logic                                     rst_n;
  logic         [   AdcLanes-1:0][AdcW-1:0] adc_data;
  carrier_cfg_t [NumCarriers-1:0]           cfg;
  logic         [NumCarriers-1:0]           restart;
  logic         [NumCarriers-1:0]           valid;
  logic         [NumCarriers-1:0][ FeW-1:0] data;
  fe_plan_t     [NumCarriers-1:0]           plan;

  iw_fe dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .adc_data_i(adc_data),
      .cfg_i     (cfg),
      .restart_i (restart),
      .valid_o   (valid),
      .data_o    (data),
      .plan_o    (plan)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // stimulus file lines: restart mask, enables, then four 12-bit samples, all hex
  // configuration lines start with "cfg" and give a carrier and its center word
  int    stim;
  int    dump;
  int    clocks;
  int    limit;
  string stim_path;
  string dump_path;

  initial begin
    int                      code;
    int                      carrier;
    logic  [           31:0] word;
    logic  [NumCarriers-1:0] restart_mask;
    logic  [NumCarriers-1:0] enable_mask;
    logic  [           11:0] lane         [4];
    string                   kind;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim");
    if (!$value$plusargs("dump=%s", dump_path)) $fatal(1, "no +dump");
    if (!$value$plusargs("limit=%d", limit)) limit = 2_000_000;
    stim = $fopen(stim_path, "r");
    dump = $fopen(dump_path, "w");
    if (stim == 0 || dump == 0) $fatal(1, "cannot open files");

    rst_n    = 1'b0;
    adc_data = '0;
    cfg      = '0;
    restart  = '0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;

    clocks = 0;
    while (!$feof(
        stim
    )) begin
      code = $fscanf(stim, "%s", kind);
      if (code != 1) break;
      if (kind == "cfg") begin
        code = $fscanf(stim, "%d %h\n", carrier, word);
        if (code != 2) $fatal(1, "bad configuration line");
        cfg[carrier].center_freq = word;
        continue;
      end
      code = $sscanf(kind, "%h", restart_mask);
      code += $fscanf(stim, "%h %h %h %h %h\n", enable_mask, lane[0], lane[1], lane[2], lane[3]);
      if (code != 6) $fatal(1, "bad stimulus line %0d", clocks);
      for (int c = 0; c < NumCarriers; c++) cfg[c].enable = enable_mask[c];
      restart  = restart_mask;
      adc_data = {lane[3], lane[2], lane[1], lane[0]};
      @(posedge clk);
      #0.5;
      // outputs sampled at this edge belong to this clock
      clocks++;
      if (clocks > limit) $fatal(1, "watchdog at %0d clocks", clocks);
    end
    $fclose(dump);
    $display("clocks %0d", clocks);
    $finish;
  end

  // record every clock after the edge, as seen by a consumer at that edge
  always @(posedge clk) begin
    if (rst_n && dump != 0) begin
      $fwrite(dump, "%h", valid);
      for (int phase = 0; phase < 2; phase++) begin
        $fwrite(dump, " %h %h %h", dut.u_stage1.lowpass_o[phase], dut.u_stage1.bandpass_o[phase],
                dut.u_stage1.highpass_o[phase]);
      end
      for (int c = 0; c < NumCarriers; c++) begin
        $fwrite(dump, " %h %h %h %h %h %h", data[c], plan[c].ok, plan[c].error, plan[c].stage1,
                plan[c].stage2, plan[c].invert);
        $fwrite(dump, " %h", plan[c].nco_word);
      end
      $fwrite(dump, "\n");
    end
  end

endmodule
