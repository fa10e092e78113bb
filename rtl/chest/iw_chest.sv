module iw_chest
  import iw_pkg::*;
  import iw_chest_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  bin_t                                       bin_i,
    input  rsearch_t                                   rsearch_i,
    input  carrier_cfg_t [NumCarriers-1:0]             cfg_i,
    input  logic         [NumCarriers-1:0]             restart_i,
    input  epoch_t       [NumCarriers-1:0]             epoch_i,
    output track_meas_t                                meas_o,
    output re_t                                        re_o,
    output logic         [NumCarriers-1:0][NoiseW-1:0] noise_var_o,
    output logic         [QueueLevelW-1:0]             job_queue_max_o
);

  `include "iw_assert.svh"

  // symbol memory: write on even clocks, read on odd clocks
  logic write_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_phase_q <= 1'b0;
    end else begin
      write_phase_q <= !write_phase_q;
    end
  end

  logic sym_we, sym_re;
  logic [SymAddrW-1:0] sym_waddr, sym_raddr;
  logic [SymWordW-1:0] sym_wdata, sym_rdata;

  iw_ram_1p #(
      .Depth(NumCarriers * 2048),
      .Width(SymWordW)
  ) u_symbol_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (sym_we || sym_re),
      .we_i   (sym_we),
      .addr_i (sym_we ? sym_waddr : sym_raddr),
      .wdata_i(sym_wdata),
      .rdata_o(sym_rdata)
  );

  // write side
  sym_evt_t start, done;
  cp_evt_t cp;
  capture_t capture;
  logic pilot_valid;
  logic [TableAddrW-1:0] pilot_addr;
  cplx_t pilot_data;

  iw_chest_write u_write (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bin_i            (bin_i),
      .epoch_i          (epoch_i),
      .ram_write_phase_i(write_phase_q),
      .start_o          (start),
      .done_o           (done),
      .cp_o             (cp),
      .capture_o        (capture),
      .ram_we_o         (sym_we),
      .ram_addr_o       (sym_waddr),
      .ram_wdata_o      (sym_wdata),
      .pilot_valid_o    (pilot_valid),
      .pilot_addr_o     (pilot_addr),
      .pilot_data_o     (pilot_data)
  );

  // measurements
  sym_done_t measured;
  rsearch_t  rsearch;
  ref_sum_t  ref_sum;

  iw_chest_meas u_meas (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .restart_i  (restart_i),
      .epoch_i    (epoch_i),
      .start_i    (start),
      .done_i     (done),
      .cp_i       (cp),
      .capture_i  (capture),
      .rsearch_i  (rsearch_i),
      .ref_sum_i  (ref_sum),
      .done_o     (measured),
      .rsearch_o  (rsearch),
      .meas_o     (meas_o),
      .noise_var_o(noise_var_o)
  );

  // triggers, queue and per-symbol state
  logic job_valid, job_pop;
  job_t job;
  logic ref_start;
  carrier_t ref_carrier;
  logic [FrameW-1:0] ref_frame;
  carrier_t [LookCopies-1:0] look_carrier;
  logic [1:0][FrameW-1:0] look_frame;
  logic [1:0][3:0] look_meta;
  logic [1:0][2:0] look_group;
  meta_t [1:0] meta;
  stamp_t [1:0] stamp;
  logic [SlotW-1:0] look_slot;
  logic slot_valid;

  iw_chest_jobs u_jobs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (restart_i),
      .epoch_i       (epoch_i),
      .start_i       (start),
      .done_i        (measured),
      .rsearch_i     (rsearch),
      .job_valid_o   (job_valid),
      .job_o         (job),
      .job_pop_i     (job_pop),
      .ref_start_i   (ref_start),
      .ref_carrier_i (ref_carrier),
      .ref_frame_i   (ref_frame),
      .look_carrier_i(look_carrier),
      .look_frame_i  (look_frame),
      .look_meta_i   (look_meta),
      .look_group_i  (look_group),
      .meta_o        (meta),
      .stamp_o       (stamp),
      .look_slot_i   (look_slot),
      .slot_valid_o  (slot_valid),
      .queue_max_o   (job_queue_max_o)
  );

  // job engine
  logic table_re, table_we;
  logic [TableAddrW-1:0] table_raddr, table_waddr;
  cplx_t table_rdata, table_wdata;

  iw_chest_engine u_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .epoch_i         (epoch_i),
      .noise_var_i     (noise_var_o),
      .job_valid_i     (job_valid),
      .job_i           (job),
      .job_pop_o       (job_pop),
      .look_carrier_o  (look_carrier),
      .look_frame_o    (look_frame),
      .look_meta_o     (look_meta),
      .look_group_o    (look_group),
      .meta_i          (meta),
      .stamp_i         (stamp),
      .look_slot_o     (look_slot),
      .slot_valid_i    (slot_valid),
      .ref_start_o     (ref_start),
      .ref_carrier_o   (ref_carrier),
      .ref_frame_o     (ref_frame),
      .ram_read_phase_i(!write_phase_q),
      .ram_re_o        (sym_re),
      .ram_addr_o      (sym_raddr),
      .ram_rdata_i     (sym_rdata),
      .table_re_o      (table_re),
      .table_raddr_o   (table_raddr),
      .table_rdata_i   (table_rdata),
      .table_we_o      (table_we),
      .table_waddr_o   (table_waddr),
      .table_wdata_o   (table_wdata),
      .ref_sum_o       (ref_sum),
      .re_o            (re_o)
  );

  // pilot table: reference writes first, write-side pilots through the hold register
  logic hold_valid_q;
  logic [TableAddrW-1:0] hold_addr_q;
  cplx_t hold_data_q;
  logic port_we;
  logic [TableAddrW-1:0] port_waddr;
  cplx_t port_wdata;
  logic side_write;

  assign side_write = !table_we && (hold_valid_q || pilot_valid);
  assign port_we = table_we || side_write;
  assign port_waddr = table_we ? table_waddr : (hold_valid_q ? hold_addr_q : pilot_addr);
  assign port_wdata = table_we ? table_wdata : (hold_valid_q ? hold_data_q : pilot_data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= pilot_valid && (table_we || hold_valid_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pilot_valid && (table_we || hold_valid_q)) begin
      hold_addr_q <= pilot_addr;
      hold_data_q <= pilot_data;
    end
  end

  // a read of the address being written takes the written value
  logic bypass, bypass_q;
  cplx_t bypass_data_q;
  cplx_t ram_table_rdata;

  assign bypass = table_re && port_we && (table_raddr == port_waddr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= bypass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bypass) begin
      bypass_data_q <= port_wdata;
    end
  end

  iw_ram_2p #(
      .Depth(NumCarriers * 1024),
      .Width($bits(cplx_t))
  ) u_pilot_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (port_we),
      .waddr_i(port_waddr),
      .wdata_i(port_wdata),
      .re_i   (table_re && !bypass),
      .raddr_i(table_raddr),
      .rdata_o(ram_table_rdata)
  );

  assign table_rdata = bypass_q ? bypass_data_q : ram_table_rdata;

  `IW_ASSERT(hold_no_overflow_a, !(pilot_valid && hold_valid_q && table_we))
  `IW_ASSERT(hold_drains_a, !(hold_valid_q && pilot_valid))
  `IW_ASSERT(symbol_port_single_a, !(sym_we && sym_re))
  `IW_ASSERT(symbol_write_phase_a, !sym_we || write_phase_q)
  `IW_ASSERT(symbol_read_phase_a, !sym_re || !write_phase_q)

endmodule
