module iw_sync_rsearch
  import iw_pkg::*;
  import iw_sync_pkg::*;
  import iw_sync_tables_pkg::RefRe;
  import iw_sync_tables_pkg::RefIm;
  import iw_sync_tables_pkg::RefW;
  import iw_sync_tables_pkg::RefLength;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  bin_t     bin_i,
    output rsearch_t result_o
);

  `include "iw_assert.svh"

  localparam int unsigned Taps = 9;
  localparam int unsigned FlushRows = 5;
  localparam int unsigned LastV = NumBinsOut - GuardBins - 1;

  typedef logic signed [RefW-1:0] ref_t;
  typedef logic signed [RefW:0] ref_wide_t;
  typedef logic signed [SearchProdW-1:0] prod_t;
  typedef logic signed [SegmentW-1:0] seg_t;
  typedef logic [ScoreW-1:0] score_t;
  typedef logic [2:0] cand_t;
  typedef enum logic [1:0] {
    SearchIdle,
    SearchStream,
    SearchFlush,
    SearchCompare
  } search_state_e;

  // candidate order -4, -2, 0, +2, +4
  function automatic bin_shift_t cand_shift(cand_t index);
    return bin_shift_t'(2 * $signed({1'b0, index}) - 4);
  endfunction

  // stream control
  search_state_e state_q;
  logic [2:0] flush_q;
  logic [3:0] drain_q;
  cand_t cmp_q;
  carrier_t carrier_q;
  epoch_t epoch_q;
  logic [FrameW-1:0] frame_q;

  logic take;
  logic row_valid, row_first;
  logic signed [VExtW-1:0] row_v;
  cplx_t row_data;
  logic signed [VExtW-1:0] flush_v;

  assign take = bin_i.valid && (bin_i.tag.kind == SymR) &&
      ((state_q == SearchIdle) ? bin_i.tag.first : (state_q == SearchStream));
  assign flush_v = VExtW'(LastV + 1) + VExtW'(flush_q);

  always_comb begin
    row_valid = take || (state_q == SearchFlush);
    row_first = take && bin_i.tag.first;
    row_v = take ? bin_i.v : flush_v;
    row_data = take ? bin_i.data : '0;
  end

  // reference taps, z(v + 4) down to z(v - 4)
  logic signed [VExtW:0] ref_index;
  logic [VW-1:0] ref_addr;
  logic b0_valid_q, b0_first_q;
  cplx_t b0_data_q;
  logic [2:0] b0_mod_q;
  ref_t entry_re_q, entry_im_q;
  logic b1_valid_q, b1_first_q;
  cplx_t b1_data_q;
  logic signed [SampleW:0] b1_data_sum_q;
  logic [2:0] b1_mod_q;
  ref_t tap_re_q[Taps];
  ref_wide_t tap_sum_q[Taps], tap_diff_q[Taps];
  logic [2:0] mod_q;

  assign ref_index = (VExtW + 1)'(row_v) + (VExtW + 1)'(GuardBins);
  assign ref_addr  = ref_index[VW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b0_valid_q <= 1'b0;
      b1_valid_q <= 1'b0;
      mod_q <= '0;
    end else begin
      b0_valid_q <= row_valid;
      b1_valid_q <= b0_valid_q;
      if (row_valid) begin
        mod_q <= row_first ? 3'd2 : ((mod_q == 3'd4) ? 3'd0 : mod_q + 1'b1);
      end
    end
  end

  // The table read takes a clock of its own, because its decoder has hundreds of loads. The sum
  // and difference of the reference are formed in the next clock, as the taps take it.
  always_ff @(posedge clk_i) begin
    if (row_valid) begin
      b0_first_q <= row_first;
      b0_data_q  <= row_data;
      b0_mod_q   <= row_first ? 3'd1 : mod_q;
      if ((ref_index >= 0) && (ref_index < (VExtW + 1)'(RefLength))) begin
        entry_re_q <= RefRe[ref_addr];
        entry_im_q <= RefIm[ref_addr];
      end else begin
        entry_re_q <= '0;
        entry_im_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b0_valid_q) begin
      b1_first_q <= b0_first_q;
      b1_data_q <= b0_data_q;
      b1_data_sum_q <= (SampleW + 1)'(b0_data_q.re) + (SampleW + 1)'(b0_data_q.im);
      b1_mod_q <= b0_mod_q;
      tap_re_q[0] <= entry_re_q;
      tap_sum_q[0] <= ref_wide_t'(entry_re_q) + ref_wide_t'(entry_im_q);
      tap_diff_q[0] <= ref_wide_t'(entry_re_q) - ref_wide_t'(entry_im_q);
      for (int k = 1; k < Taps; k++) begin
        tap_re_q[k]   <= b0_first_q ? '0 : tap_re_q[k-1];
        tap_sum_q[k]  <= b0_first_q ? '0 : tap_sum_q[k-1];
        tap_diff_q[k] <= b0_first_q ? '0 : tap_diff_q[k-1];
      end
    end
  end

  // Partial products of y z* in three real multiplications, with y = a + jb and z = c + jd:
  // re = c (a + b) - b (c - d) and im = c (a + b) - a (c + d).
  logic b2_valid_q, b2_first_q;
  logic [2:0] b2_mod_q;
  prod_t b2_common_q[NumCandidates], b2_re_q[NumCandidates], b2_im_q[NumCandidates];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q <= 1'b0;
    end else begin
      b2_valid_q <= b1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b2_first_q <= b1_first_q;
    b2_mod_q   <= b1_mod_q;
    for (int s = 0; s < NumCandidates; s++) begin
      b2_common_q[s] <= prod_t'(b1_data_sum_q * tap_re_q[2*s]);
      b2_re_q[s] <= prod_t'(b1_data_q.im * tap_diff_q[2*s]);
      b2_im_q[s] <= prod_t'(b1_data_q.re * tap_sum_q[2*s]);
    end
  end

  // segment sums, one candidate closes a segment per row
  seg_t acc_re_q[NumCandidates], acc_im_q[NumCandidates];
  seg_t sum_re[NumCandidates], sum_im[NumCandidates];
  logic [NumCandidates-1:0] closes;
  logic b3_valid_q, b3_first_q;
  seg_t b3_re_q, b3_im_q;
  cand_t b3_cand_q, b4_cand_q;

  always_comb begin
    for (int s = 0; s < NumCandidates; s++) begin
      sum_re[s] = acc_re_q[s] + seg_t'(b2_common_q[s]) - seg_t'(b2_re_q[s]);
      sum_im[s] = acc_im_q[s] + seg_t'(b2_common_q[s]) - seg_t'(b2_im_q[s]);
      closes[s] = b2_mod_q == 3'((2 * s) % 5);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b3_valid_q <= 1'b0;
    end else begin
      b3_valid_q <= b2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b3_first_q <= b2_first_q;

    // the sums are cleared a clock ahead of a first row, to keep the mux off the adders
    for (int s = 0; s < NumCandidates; s++) begin
      if (b1_valid_q && b1_first_q) begin
        acc_re_q[s] <= '0;
        acc_im_q[s] <= '0;
      end else if (b2_valid_q) begin
        acc_re_q[s] <= closes[s] ? '0 : sum_re[s];
        acc_im_q[s] <= closes[s] ? '0 : sum_im[s];
      end
      if (b2_valid_q && closes[s]) begin
        b3_re_q <= sum_re[s];
        b3_im_q <= sum_im[s];
      end
    end
    b3_cand_q <= '0;
    for (int s = 0; s < NumCandidates; s++) begin
      if (closes[s]) begin
        b3_cand_q <= cand_t'(s);
      end
    end
  end

  // squared magnitudes
  logic b4_valid_q, b4_first_q;
  logic signed [SquareInW-1:0] b3_sq_re, b3_sq_im;
  logic [2*SquareInW-1:0] b4_re_q, b4_im_q;

  assign b3_sq_re = SquareInW'(b3_re_q >>> SegmentShift);
  assign b3_sq_im = SquareInW'(b3_im_q >>> SegmentShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b4_valid_q <= 1'b0;
    end else begin
      b4_valid_q <= b3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b4_first_q <= b3_first_q;
    b4_cand_q <= b3_cand_q;
    b4_re_q <= (2 * SquareInW)'(b3_sq_re * b3_sq_re);
    b4_im_q <= (2 * SquareInW)'(b3_sq_im * b3_sq_im);
  end

  // segment power
  logic b5_valid_q, b5_first_q;
  cand_t  b5_cand_q;
  score_t b5_power_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b5_valid_q <= 1'b0;
    end else begin
      b5_valid_q <= b4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b5_first_q <= b4_first_q;
    b5_cand_q  <= b4_cand_q;
    b5_power_q <= score_t'(b4_re_q) + score_t'(b4_im_q);
  end

  // scores, one adder shared by the candidates in turn
  score_t score_q[NumCandidates];
  score_t score_next;

  assign score_next = (b5_first_q ? '0 : score_q[b5_cand_q]) + b5_power_q;

  always_ff @(posedge clk_i) begin
    if (b5_valid_q) begin
      for (int s = 0; s < NumCandidates; s++) begin
        if (b5_cand_q == cand_t'(s)) begin
          score_q[s] <= score_next;
        end else if (b5_first_q) begin
          score_q[s] <= '0;
        end
      end
    end
  end

  // best and runner-up, lower shift wins a tie
  score_t best_q, second_q;
  cand_t best_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SearchIdle;
      flush_q <= '0;
      drain_q <= '0;
      cmp_q <= '0;
      best_q <= '0;
      second_q <= '0;
      best_index_q <= '0;
      carrier_q <= '0;
      epoch_q <= '0;
      frame_q <= '0;
      result_o.valid <= 1'b0;
    end else begin
      result_o.valid <= 1'b0;
      unique case (state_q)
        SearchIdle: begin
          if (take) begin
            state_q   <= SearchStream;
            carrier_q <= bin_i.tag.carrier;
            epoch_q   <= bin_i.tag.epoch;
            frame_q   <= bin_i.tag.frame;
          end
        end
        SearchStream: begin
          if (!take) begin
            state_q <= SearchIdle;
          end else if (bin_i.tag.last) begin
            state_q <= SearchFlush;
            flush_q <= '0;
          end
        end
        SearchFlush: begin
          flush_q <= flush_q + 1'b1;
          if (flush_q == 3'(FlushRows - 1)) begin
            state_q <= SearchCompare;
            drain_q <= '0;
            cmp_q   <= '0;
          end
        end
        SearchCompare: begin
          if (drain_q < 4'd6) begin
            drain_q <= drain_q + 1'b1;
          end else begin
            cmp_q <= cmp_q + 1'b1;
            if (cmp_q == cand_t'(NumCandidates)) begin
              state_q <= SearchIdle;
              result_o.valid <= 1'b1;
            end else if (cmp_q == '0) begin
              best_q <= score_q[0];
              second_q <= '0;
              best_index_q <= '0;
            end else if (score_q[cmp_q] > best_q) begin
              best_q <= score_q[cmp_q];
              second_q <= best_q;
              best_index_q <= cmp_q;
            end else if (score_q[cmp_q] > second_q) begin
              second_q <= score_q[cmp_q];
            end
          end
        end
        default: begin
          state_q <= SearchIdle;
        end
      endcase
    end
  end

  always_comb begin
    result_o.carrier = carrier_q;
    result_o.epoch = epoch_q;
    result_o.frame = frame_q;
    result_o.pass = best_q >= (second_q << 1);
    result_o.shift = cand_shift(best_index_q);
  end

  `IW_ASSERT(
      stream_no_gap_a,
      !(state_q == SearchStream) || !bin_i.valid || (bin_i.tag.kind != SymR) || !bin_i.tag.first)

endmodule
