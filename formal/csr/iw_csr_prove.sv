module iw_csr_prove
  import iw_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic         [   ApbAddrW-1:0]             paddr_i,
    input logic                                       psel_i,
    input logic                                       penable_i,
    input logic                                       pwrite_i,
    input logic         [   ApbDataW-1:0]             pwdata_i,
    input logic         [ ApbDataW/8-1:0]             pstrb_i,
    input fe_plan_t     [NumCarriers-1:0]             plan_i,
    input sync_status_t [NumCarriers-1:0]             sync_status_i,
    input logic         [NumCarriers-1:0][NoiseW-1:0] noise_var_i,
    input logic         [QueueLevelW-1:0]             job_queue_max_i,
    input carrier_evt_t [NumCarriers-1:0]             events_i
);

  // reset in the first clock only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk_i) rst_ni == started_q);

  iw_csr u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .paddr_i        (paddr_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (3'b000),
      .prdata_o       (),
      .pready_o       (),
      .pslverr_o      (),
      .cfg_o          (),
      .restart_o      (),
      .epoch_o        (),
      .plan_i         (plan_i),
      .sync_status_i  (sync_status_i),
      .noise_var_i    (noise_var_i),
      .job_queue_max_i(job_queue_max_i),
      .events_i       (events_i),
      .gap_set_o      (),
      .irq_o          ()
  );

endmodule
