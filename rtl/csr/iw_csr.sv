module iw_csr
  import iw_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic         [   ApbAddrW-1:0]             paddr_i,
    input  logic                                       psel_i,
    input  logic                                       penable_i,
    input  logic                                       pwrite_i,
    input  logic         [   ApbDataW-1:0]             pwdata_i,
    input  logic         [ ApbDataW/8-1:0]             pstrb_i,
    input  logic         [            2:0]             pprot_i,
    output logic         [   ApbDataW-1:0]             prdata_o,
    output logic                                       pready_o,
    output logic                                       pslverr_o,
    output carrier_cfg_t [NumCarriers-1:0]             cfg_o,
    output logic         [NumCarriers-1:0]             restart_o,
    output epoch_t       [NumCarriers-1:0]             epoch_o,
    input  fe_plan_t     [NumCarriers-1:0]             plan_i,
    input  sync_status_t [NumCarriers-1:0]             sync_status_i,
    input  logic         [NumCarriers-1:0][NoiseW-1:0] noise_var_i,
    input  logic         [QueueLevelW-1:0]             job_queue_max_i,
    input  carrier_evt_t [NumCarriers-1:0]             events_i,
    output logic         [NumCarriers-1:0]             gap_set_o,
    output logic                                       irq_o
);

  `include "iw_assert.svh"

  localparam int unsigned RegionW = 4;
  localparam int unsigned OffsetW = 8;
  localparam int unsigned NumCauses = 6;
  localparam int unsigned CauseStride = 8;
  localparam int unsigned NumCounters = 8;

  // global map
  localparam logic [OffsetW-1:0] AddrId = 8'h00;
  localparam logic [OffsetW-1:0] AddrJobQueueMax = 8'h04;
  localparam logic [OffsetW-1:0] AddrIrqStatus = 8'h10;
  localparam logic [OffsetW-1:0] AddrIrqEnable = 8'h14;
  localparam logic [OffsetW-1:0] AddrIrqPending = 8'h18;
  localparam logic [ApbDataW-1:0] IdValue = 32'h4957_0100;

  logic [    RegionW-1:0]                region;
  logic [    OffsetW-1:0]                offset;
  logic                                  access;
  logic                                  sample;
  logic                                  write;
  logic [   ApbDataW-1:0]                wmask;
  logic                                  mapped;
  logic                                  read_only;
  logic                                  error;
  logic [   ApbDataW-1:0]                read_word;
  logic [   ApbDataW-1:0]                rdata;
  logic [   ApbDataW-1:0]                prdata_q;
  logic [   ApbDataW-1:0]                prdata_d;
  logic                                  pslverr_q;
  logic                                  pslverr_d;
  logic                                  pready_q;
  logic                                  global_mapped;
  logic                                  global_read_only;
  logic [   ApbDataW-1:0]                global_rdata;

  logic [NumCarriers-1:0]                carrier_sel;
  logic [NumCarriers-1:0]                carrier_mapped;
  logic [NumCarriers-1:0]                carrier_read_only;
  logic [NumCarriers-1:0][ ApbDataW-1:0] carrier_rdata;
  logic [NumCarriers-1:0][NumCauses-1:0] cause;

  logic [   ApbDataW-1:0]                irq_status_q;
  logic [   ApbDataW-1:0]                irq_status_d;
  logic [   ApbDataW-1:0]                irq_enable_q;
  logic [   ApbDataW-1:0]                irq_set;
  logic [   ApbDataW-1:0]                irq_mask;
  logic                                  irq_q;

  // apb decode
  assign region = paddr_i[ApbAddrW-1-:RegionW];
  assign offset = {paddr_i[OffsetW-1:2], 2'b00};
  assign access = psel_i && penable_i && pready_o;
  assign sample = psel_i && !access;
  assign write  = access && pwrite_i && mapped && !read_only;

  for (genvar b = 0; b < ApbDataW / 8; b++) begin : g_wmask
    assign wmask[8*b+:8] = {8{pstrb_i[b]}};
  end

  always_comb begin
    mapped = global_mapped && (region == '0);
    read_only = global_read_only;
    rdata = global_rdata;
    for (int c = 0; c < NumCarriers; c++) begin
      carrier_sel[c] = (32'(region) == c + 1);
      if (carrier_sel[c]) begin
        mapped = carrier_mapped[c];
        read_only = carrier_read_only[c];
        rdata = carrier_rdata[c];
      end
    end
  end

  // The response is decided at the edge that ends the setup phase, or a wait state, and held
  // through the completing clock, so no input reaches prdata_o, pslverr_o or pready_o.
  assign error = !mapped || (pwrite_i && read_only);
  assign read_word = (pwrite_i || !mapped) ? '0 : rdata;
  assign prdata_d = sample ? read_word : '0;
  assign pslverr_d = sample && error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
      pready_q  <= 1'b0;
    end else begin
      prdata_q  <= prdata_d;
      pslverr_q <= pslverr_d;
      pready_q  <= 1'b1;
    end
  end

  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;
  assign pready_o  = pready_q;

  // global registers
  for (genvar c = 0; c < NumCarriers; c++) begin : g_irq_layout
    assign irq_set[CauseStride*c+:CauseStride]  = CauseStride'(cause[c]);
    assign irq_mask[CauseStride*c+:CauseStride] = CauseStride'({NumCauses{1'b1}});
  end

  always_comb begin
    global_mapped = 1'b1;
    global_read_only = 1'b1;
    global_rdata = '0;
    unique case (offset)
      AddrId: global_rdata = IdValue;
      AddrJobQueueMax: global_rdata = ApbDataW'(job_queue_max_i);
      AddrIrqStatus: begin
        global_read_only = 1'b0;
        global_rdata = irq_status_q;
      end
      AddrIrqEnable: begin
        global_read_only = 1'b0;
        global_rdata = irq_enable_q;
      end
      AddrIrqPending: global_rdata = irq_status_q & irq_enable_q;
      default: global_mapped = 1'b0;
    endcase
  end

  // a set in the clock of its clear wins
  always_comb begin
    irq_status_d = irq_status_q;
    if (write && (region == '0) && (offset == AddrIrqStatus)) begin
      irq_status_d = irq_status_q & ~(pwdata_i & wmask);
    end
    irq_status_d = irq_status_d | irq_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      if (write && (region == '0) && (offset == AddrIrqEnable)) begin
        irq_enable_q <= ((irq_enable_q & ~wmask) | (pwdata_i & wmask)) & irq_mask;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // carriers
  for (genvar c = 0; c < NumCarriers; c++) begin : g_carrier
    iw_csr_carrier #(
        .OffsetW    (OffsetW),
        .NumCauses  (NumCauses),
        .NumCounters(NumCounters)
    ) u_carrier (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .offset_i     (offset),
        .write_i      (write && carrier_sel[c]),
        .wdata_i      (pwdata_i),
        .wmask_i      (wmask),
        .mapped_o     (carrier_mapped[c]),
        .read_only_o  (carrier_read_only[c]),
        .rdata_o      (carrier_rdata[c]),
        .cfg_o        (cfg_o[c]),
        .restart_o    (restart_o[c]),
        .epoch_o      (epoch_o[c]),
        .plan_i       (plan_i[c]),
        .sync_status_i(sync_status_i[c]),
        .noise_var_i  (noise_var_i[c]),
        .events_i     (events_i[c]),
        .gap_set_o    (gap_set_o[c]),
        .cause_o      (cause[c])
    );
  end

  // apb master rules
  `IW_ASSERT_KNOWN(psel_known_a, psel_i)
  `IW_ASSERT(penable_after_setup_a, (psel_i && penable_i) |-> $past(psel_i))
  `IW_ASSERT(stable_in_access_a, (psel_i && penable_i) |-> $stable({paddr_i, pwrite_i, pwdata_i}))
  `IW_ASSERT(strobes_stable_a, (psel_i && penable_i) |-> $stable(pstrb_i))
  `IW_ASSERT(access_after_setup_a, $past(rst_ni && sample) |-> (psel_i && penable_i))

  // response from flops, decided one edge ahead
  `IW_ASSERT(prdata_registered_a, $past(rst_ni) |-> (prdata_o == $past(prdata_d)))
  `IW_ASSERT(pslverr_registered_a, $past(rst_ni) |-> (pslverr_o == $past(pslverr_d)))
  `IW_ASSERT(pready_registered_a, pready_o == $past(rst_ni))
  `IW_ASSERT(read_sampled_before_access_a, access |-> (prdata_o == $past(read_word)))
  `IW_ASSERT(error_sampled_before_access_a, access |-> (pslverr_o == $past(error)))

  // apb slave rules
  `IW_ASSERT(err_only_in_access_a, pslverr_o |-> access)
  `IW_ASSERT(data_only_in_read_a, (prdata_o != '0) |-> (access && !pwrite_i))
  `IW_ASSERT(no_write_on_error_a, write |-> !pslverr_o)
  `IW_ASSERT(err_with_ready_a, pslverr_o |-> pready_o)
  `IW_ASSERT(data_with_ready_a, (prdata_o != '0) |-> pready_o)
  `IW_ASSERT(no_data_on_error_a, pslverr_o |-> (prdata_o == '0))
  `IW_PROVE(err_with_ready_p, !pslverr_q || pready_q)
  `IW_PROVE(data_with_ready_p, (prdata_q == '0) || pready_q)
  `IW_PROVE(no_data_on_error_p, !pslverr_q || (prdata_q == '0))

  // interrupt status
  `IW_ASSERT(irq_bits_in_layout_a, ((irq_status_q | irq_enable_q) & ~irq_mask) == '0)
  `IW_ASSERT(set_beats_clear_a, (irq_status_d & irq_set) == irq_set)
  `IW_PROVE(set_beats_clear_p, (irq_status_d & irq_set) == irq_set)

  logic unused;
  assign unused = ^{pprot_i, paddr_i[1:0]};

endmodule
