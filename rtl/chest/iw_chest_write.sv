module iw_chest_write
  import iw_pkg::*;
  import iw_chest_pkg::*;
  import iw_chest_tables_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  bin_t                       bin_i,
    input  epoch_t   [NumCarriers-1:0] epoch_i,
    input  logic                       ram_write_phase_i,
    output sym_evt_t                   start_o,
    output sym_evt_t                   done_o,
    output cp_evt_t                    cp_o,
    output capture_t                   capture_o,
    output logic                       ram_we_o,
    output logic     [   SymAddrW-1:0] ram_addr_o,
    output logic     [   SymWordW-1:0] ram_wdata_o,
    output logic                       pilot_valid_o,
    output logic     [ TableAddrW-1:0] pilot_addr_o,
    output cplx_t                      pilot_data_o
);

  `include "iw_assert.svh"

  localparam logic signed [VExtW-1:0] FirstV = -VExtW'(signed'(GuardBins));
  localparam logic signed [VExtW-1:0] LastV = VExtW'(NumActive + GuardBins);

  bin_t bin_q;
  logic accept_q;

  sym_info_t cur_q, cur_d;
  logic active_q, active_d;
  logic signed [VExtW-1:0] expect_q, expect_d;
  logic [SlotW-1:0] next_slot_q[NumCarriers];
  logic [SlotW-1:0] alloc_slot;

  logic [1:0] phase3_q, phase3_d;
  logic signed [GridW+1:0] grid_q, grid_d;
  logic [3:0] cp_index_q, cp_index_d;
  logic cp_done_q, cp_done_d;

  cplx_t low_q;
  logic [SymWordAddrW-1:0] word_index;

  // input register and epoch filter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= bin_i.valid && (bin_i.tag.epoch == epoch_i[bin_i.tag.carrier]);
    end
  end

  always_ff @(posedge clk_i) begin
    bin_q <= bin_i;
  end

  // symbol context
  logic at_first, at_last, in_order;

  assign at_first = accept_q && bin_q.tag.first && (bin_q.v == FirstV);
  assign in_order = accept_q && active_q && (bin_q.v == expect_q) &&
                    (bin_q.tag.carrier == cur_q.carrier);
  assign at_last = in_order && bin_q.tag.last && (bin_q.v == LastV);
  assign alloc_slot = next_slot_q[bin_q.tag.carrier];

  always_comb begin
    cur_d = cur_q;
    active_d = active_q;
    expect_d = expect_q;
    if (at_first) begin
      cur_d.carrier = bin_q.tag.carrier;
      cur_d.epoch = bin_q.tag.epoch;
      cur_d.kind = bin_q.tag.kind;
      cur_d.frame = bin_q.tag.frame;
      cur_d.data_index = bin_q.tag.data_index;
      cur_d.win_offset = bin_q.tag.win_offset;
      cur_d.bin_shift = bin_q.tag.bin_shift;
      cur_d.uncorrected = bin_q.tag.uncorrected;
      cur_d.slot = alloc_slot;
      active_d = 1'b1;
      expect_d = FirstV + 1'b1;
    end else if (in_order) begin
      expect_d = expect_q + 1'b1;
      if (at_last) begin
        active_d = 1'b0;
      end
    end else if (accept_q) begin
      // a bin out of order ends the symbol without a done event
      active_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= '0;
      active_q <= 1'b0;
      expect_q <= '0;
      for (int c = 0; c < NumCarriers; c++) begin
        next_slot_q[c] <= '0;
      end
    end else begin
      cur_q <= cur_d;
      active_q <= active_d;
      expect_q <= expect_d;
      if (at_first && (bin_q.tag.kind != SymS)) begin
        next_slot_q[bin_q.tag.carrier] <= (alloc_slot == SlotW'(NumSlots - 1)) ? '0 : alloc_slot + 1'b1;
      end
    end
  end

  // start and done events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_o <= '0;
      done_o  <= '0;
    end else begin
      start_o.valid <= at_first;
      start_o.info  <= cur_d;
      done_o.valid  <= at_last;
      done_o.info   <= cur_q;
    end
  end

  // grid and continual pilot counters, grid = floor((v - 1) / 3)
  logic valid_bin;
  logic [VW-1:0] v_unsigned;
  logic in_band;
  logic [3:0] cp_match;

  assign valid_bin = at_first || in_order;
  assign v_unsigned = VW'(bin_q.v);
  assign in_band = (bin_q.v >= 0) && (bin_q.v <= VExtW'(NumActive));

  always_comb begin
    phase3_d = phase3_q;
    grid_d = grid_q;
    cp_index_d = cp_index_q;
    cp_done_d = cp_done_q;
    if (at_first) begin
      phase3_d = 2'd2;
      grid_d = -(GridW + 2)'(2);
      cp_index_d = '0;
      cp_done_d = 1'b0;
    end else if (in_order) begin
      if (phase3_q == 2'd2) begin
        phase3_d = 2'd0;
        grid_d   = grid_q + 1'b1;
      end else begin
        phase3_d = phase3_q + 1'b1;
      end
      if (!cp_done_q && in_band && (v_unsigned == ContPilotV[cp_index_q] + 10'd4)) begin
        cp_index_d = cp_index_q + 1'b1;
        cp_done_d  = &cp_index_q;
      end
    end
  end

  // counters describe the bin after the first, so at_first uses its own values
  logic [1:0] phase3_now;
  logic signed [GridW+1:0] grid_now;
  logic [3:0] cp_index_now;
  logic cp_done_now;

  assign phase3_now = at_first ? 2'd1 : phase3_q;
  assign grid_now = at_first ? -(GridW + 2)'(2) : grid_q;
  assign cp_index_now = at_first ? 4'd0 : cp_index_q;
  assign cp_done_now = at_first ? 1'b0 : cp_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase3_q <= '0;
      grid_q <= '0;
      cp_index_q <= '0;
      cp_done_q <= 1'b0;
    end else begin
      phase3_q <= phase3_d;
      grid_q <= grid_d;
      cp_index_q <= cp_index_d;
      cp_done_q <= cp_done_d;
    end
  end

  // continual pilots and the r capture at shifts -4, -2, 0, 2, 4
  sym_kind_e kind_now;
  logic signed [VExtW:0] cp_distance;

  assign kind_now = at_first ? bin_q.tag.kind : cur_q.kind;
  assign cp_distance = (VExtW + 1)'(bin_q.v) - (VExtW + 1)'(ContPilotV[cp_index_now]);

  always_comb begin
    cp_match = 4'd0;
    case (cp_distance)
      -(VExtW + 1)'(4): cp_match = 4'd1;
      -(VExtW + 1)'(2): cp_match = 4'd2;
      (VExtW + 1)'(0): cp_match = 4'd3;
      (VExtW + 1)'(2): cp_match = 4'd4;
      (VExtW + 1)'(4): cp_match = 4'd5;
      default: cp_match = 4'd0;
    endcase
  end

  logic cp_valid_q, capture_valid_q;
  logic [3:0] cp_out_index_q;
  logic [6:0] capture_addr_q;
  cplx_t pilot_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cp_valid_q <= 1'b0;
      capture_valid_q <= 1'b0;
    end else begin
      cp_valid_q <= valid_bin && !cp_done_now && (kind_now == SymD) && (cp_match == 4'd3);
      capture_valid_q <= valid_bin && !cp_done_now && (kind_now == SymR) && (cp_match != 4'd0);
    end
  end

  always_ff @(posedge clk_i) begin
    cp_out_index_q <= cp_index_now;
    capture_addr_q <= 7'((32'(cp_match) - 1) * 16 + 32'(cp_index_now));
    pilot_bin_q <= bin_q.data;
  end

  assign cp_o = '{valid: cp_valid_q, index: cp_out_index_q, data: pilot_bin_q};
  assign capture_o = '{valid: capture_valid_q, addr: capture_addr_q, data: pilot_bin_q};

  // scattered pilot least squares, (3 s y + 2) >>> 2
  sym_info_t info_now;
  logic is_pilot;
  logic pilot_sign;
  logic signed [SampleW+2:0] triple_re, triple_im;

  assign info_now = at_first ? cur_d : cur_q;
  assign is_pilot = valid_bin && (info_now.kind == SymD) && (phase3_now == 2'd0) &&
                    (grid_now >= 0) && (grid_now < (GridW + 2)'(NumGridPilots)) &&
                    (grid_now[1:0] == info_now.data_index[1:0]);
  assign pilot_sign = PilotSign[v_unsigned];
  assign triple_re = 3 * (SampleW + 3)'(bin_q.data.re);
  assign triple_im = 3 * (SampleW + 3)'(bin_q.data.im);

  logic signed [SampleW+2:0] signed_re, signed_im;

  assign signed_re = pilot_sign ? -triple_re : triple_re;
  assign signed_im = pilot_sign ? -triple_im : triple_im;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_valid_o <= 1'b0;
    end else begin
      pilot_valid_o <= is_pilot;
    end
  end

  always_ff @(posedge clk_i) begin
    pilot_addr_o <= {
      info_now.carrier, info_now.frame[0], info_now.data_index[2], grid_now[GridW-1:0]
    };
    pilot_data_o.re <= SampleW'((signed_re + (SampleW + 3)'(2)) >>> 2);
    pilot_data_o.im <= SampleW'((signed_im + (SampleW + 3)'(2)) >>> 2);
  end

  // two bins per word, the even v + 4 low
  logic word_push;
  logic [SymWordW-1:0] word_data;
  logic [SymAddrW-1:0] word_addr;
  logic signed [VExtW-1:0] v_offset;

  assign v_offset   = bin_q.v + VExtW'(GuardBins);
  assign word_index = SymWordAddrW'(v_offset >>> 1);
  assign word_push  = valid_bin && (info_now.kind != SymS) && (v_offset[0] || (bin_q.v == LastV));
  assign word_data  = v_offset[0] ? {bin_q.data, low_q} : {$bits(cplx_t)'(0), bin_q.data};
  assign word_addr  = {info_now.carrier, slot_base(info_now.slot) + 11'(word_index)};

  always_ff @(posedge clk_i) begin
    if (valid_bin && !v_offset[0]) begin
      low_q <= bin_q.data;
    end
  end

  // write buffer for the alternate-clock port
  logic [SymWordW-1:0] fifo_data_q[2];
  logic [SymAddrW-1:0] fifo_addr_q[2];
  logic [1:0] fifo_count_q;
  logic fifo_pop;

  assign fifo_pop = ram_write_phase_i && (fifo_count_q != 2'd0);
  assign ram_we_o = fifo_pop;
  assign ram_addr_o = fifo_addr_q[0];
  assign ram_wdata_o = fifo_data_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_count_q <= '0;
    end else begin
      fifo_count_q <= fifo_count_q + 2'(word_push) - 2'(fifo_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) begin
      fifo_data_q[0] <= fifo_data_q[1];
      fifo_addr_q[0] <= fifo_addr_q[1];
    end
    if (word_push) begin
      if (fifo_count_q == 2'd0 || (fifo_count_q == 2'd1 && fifo_pop)) begin
        fifo_data_q[0] <= word_data;
        fifo_addr_q[0] <= word_addr;
      end else begin
        fifo_data_q[1] <= word_data;
        fifo_addr_q[1] <= word_addr;
      end
    end
  end

  `IW_ASSERT(write_fifo_no_overflow_a, !(word_push && !fifo_pop && (fifo_count_q == 2'd2)))
  `IW_ASSERT(write_fifo_count_a, fifo_count_q <= 2'd2)
  `IW_ASSERT(bins_in_order_a, !(accept_q && active_q && !at_first) || in_order)
  `IW_ASSERT_KNOWN(done_known_a, done_o.valid)

endmodule
