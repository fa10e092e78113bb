module iw_sync_corr
  import iw_pkg::*;
  import iw_sync_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  mux_sample_t                         sample_i,
    input  logic        [NumCarriers-1:0]       restart_i,
    input  epoch_t      [NumCarriers-1:0]       epoch_i,
    input  logic        [NumCarriers-1:0][15:0] threshold_i,
    output corr_row_t                           row_o
);

  `include "iw_assert.svh"

  typedef logic signed [CorrSampleW-1:0] corr_sample_t;
  typedef logic signed [2*CorrSampleW:0] prod_t;
  typedef logic [2*CorrSampleW-1:0] power_t;

  typedef struct packed {
    corr_sample_t re;
    corr_sample_t im;
  } corr_cplx_t;

  typedef struct packed {
    logic valid;
    carrier_t carrier;
    epoch_t epoch;
    logic [CountW-1:0] count;
    logic [DelayAddrW-1:0] addr;
    cplx_t data;
  } entry_t;

  function automatic corr_sample_t narrow(logic signed [SampleW-1:0] value);
    logic signed [SampleW:0] rounded;
    rounded = ((SampleW + 1)'(value) + (SampleW + 1)'(8)) >>> 4;
    if (rounded > (SampleW + 1)'(2 ** (CorrSampleW - 1) - 1)) begin
      return corr_sample_t'(2 ** (CorrSampleW - 1) - 1);
    end
    return corr_sample_t'(rounded);
  endfunction

  // The sample counters take restart_i as it comes, because a sample in the restart clock already
  // counts as the carrier's first. Every later stage clears from the registered copy.
  logic [NumCarriers-1:0] restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= '0;
    end else begin
      restart_q <= restart_i;
    end
  end

  // sample counters and write pointers
  logic [CountW-1:0] count_q[NumCarriers];
  logic [DelayAddrW-1:0] wptr_q[NumCarriers];
  entry_t s1_q, s2_q, s3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCarriers; c++) begin
        count_q[c] <= '0;
        wptr_q[c]  <= '0;
      end
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
    end else begin
      for (int c = 0; c < NumCarriers; c++) begin
        if (restart_i[c]) begin
          count_q[c] <= '0;
          wptr_q[c]  <= '0;
        end
      end
      if (sample_i.valid) begin
        count_q[sample_i.carrier] <= restart_i[sample_i.carrier] ? CountW'(1) :
            (count_q[sample_i.carrier] == CountW'(FftN)) ? CountW'(FftN) :
            count_q[sample_i.carrier] + 1'b1;
        wptr_q[sample_i.carrier] <= restart_i[sample_i.carrier] ? DelayAddrW'(1) :
            wptr_q[sample_i.carrier] + 1'b1;
      end
      s1_q.valid <= sample_i.valid;
      s1_q.carrier <= sample_i.carrier;
      s1_q.epoch   <= epoch_i[sample_i.carrier];
      s1_q.count   <= restart_i[sample_i.carrier] ? '0 : count_q[sample_i.carrier];
      s1_q.addr    <= restart_i[sample_i.carrier] ? '0 : wptr_q[sample_i.carrier];
      s1_q.data    <= sample_i.data;
      s2_q <= s1_q;
      s3_q <= s2_q;
    end
  end

  // delay lines, read oldest, read middle, then write
  logic [NumCarriers-1:0] ram_req, ram_we;
  logic [NumCarriers-1:0][DelayAddrW-1:0] ram_addr;
  logic [NumCarriers-1:0][ 2*SampleW-1:0] ram_rdata;

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      ram_req[c]  = 1'b0;
      ram_we[c]   = 1'b0;
      ram_addr[c] = '0;
      if (s1_q.valid && (s1_q.carrier == carrier_t'(c))) begin
        ram_req[c]  = 1'b1;
        ram_addr[c] = s1_q.addr;
      end else if (s2_q.valid && (s2_q.carrier == carrier_t'(c))) begin
        ram_req[c]  = 1'b1;
        ram_addr[c] = s2_q.addr - DelayAddrW'(HalfLen);
      end else if (s3_q.valid && (s3_q.carrier == carrier_t'(c))) begin
        ram_req[c]  = 1'b1;
        ram_we[c]   = 1'b1;
        ram_addr[c] = s3_q.addr;
      end
    end
  end

  for (genvar c = 0; c < NumCarriers; c++) begin : g_delay
    iw_ram_1p #(
        .Depth(FftN),
        .Width(2 * SampleW)
    ) u_delay (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req[c]),
        .we_i   (ram_we[c]),
        .addr_i (ram_addr[c]),
        .wdata_i(s3_q.data),
        .rdata_o(ram_rdata[c])
    );
  end

  // products of new, middle and oldest sample
  cplx_t s3_old_q, s4_old_q, mid_read;
  corr_cplx_t s4_new_q, s4_mid_q, s4_old_narrow_q;
  logic s4_valid_q;
  carrier_t s4_carrier_q;
  epoch_t s4_epoch_q;
  logic [CountW-1:0] s4_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_q.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_old_q           <= cplx_t'(ram_rdata[s2_q.carrier]);
    s4_old_q           <= s3_old_q;
    s4_carrier_q       <= s3_q.carrier;
    s4_epoch_q         <= s3_q.epoch;
    s4_count_q         <= s3_q.count;

    // narrowed and masked a stage ahead of the products
    s4_new_q.re        <= narrow(s3_q.data.re);
    s4_new_q.im        <= narrow(s3_q.data.im);
    s4_mid_q.re        <= (s3_q.count >= CountW'(HalfLen)) ? narrow(mid_read.re) : '0;
    s4_mid_q.im        <= (s3_q.count >= CountW'(HalfLen)) ? narrow(mid_read.im) : '0;
    s4_old_narrow_q.re <= (s3_q.count >= CountW'(FftN)) ? narrow(s3_old_q.re) : '0;
    s4_old_narrow_q.im <= (s3_q.count >= CountW'(FftN)) ? narrow(s3_old_q.im) : '0;
  end

  assign mid_read = cplx_t'(ram_rdata[s3_q.carrier]);

  corr_sample_t new_re, new_im, mid_re, mid_im, old_re, old_im;
  prod_t in_re, in_im, out_re, out_im;
  power_t in_pow, mid_pow, out_pow;

  always_comb begin
    new_re  = s4_new_q.re;
    new_im  = s4_new_q.im;
    mid_re  = s4_mid_q.re;
    mid_im  = s4_mid_q.im;
    old_re  = s4_old_narrow_q.re;
    old_im  = s4_old_narrow_q.im;
    in_re   = prod_t'(new_re * mid_re) + prod_t'(new_im * mid_im);
    in_im   = prod_t'(new_im * mid_re) - prod_t'(new_re * mid_im);
    out_re  = prod_t'(mid_re * old_re) + prod_t'(mid_im * old_im);
    out_im  = prod_t'(mid_im * old_re) - prod_t'(mid_re * old_im);
    in_pow  = power_t'(new_re * new_re) + power_t'(new_im * new_im);
    mid_pow = power_t'(mid_re * mid_re) + power_t'(mid_im * mid_im);
    out_pow = power_t'(old_re * old_re) + power_t'(old_im * old_im);
  end

  typedef struct packed {
    logic valid;
    carrier_t carrier;
    epoch_t epoch;
    logic [CountW-1:0] count;
    cplx_t old;
  } tail_t;

  tail_t s5_q, s6_q;
  prod_t s5_in_re_q, s5_in_im_q, s5_out_re_q, s5_out_im_q;
  power_t s5_in_pow_q, s5_mid_pow_q, s5_out_pow_q;
  logic signed [2*CorrSampleW+1:0] s6_dp_re_q, s6_dp_im_q;
  logic signed [2*CorrSampleW:0] s6_de_q, s6_de_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_q <= '0;
      s6_q <= '0;
    end else begin
      s5_q.valid   <= s4_valid_q;
      s6_q         <= s5_q;
      s5_q.carrier <= s4_carrier_q;
      s5_q.epoch   <= s4_epoch_q;
      s5_q.count   <= s4_count_q;
      s5_q.old     <= s4_old_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_in_re_q   <= in_re;
    s5_in_im_q   <= in_im;
    s5_out_re_q  <= out_re;
    s5_out_im_q  <= out_im;
    s5_in_pow_q  <= in_pow;
    s5_mid_pow_q <= mid_pow;
    s5_out_pow_q <= out_pow;
    s6_dp_re_q   <= (2 * CorrSampleW + 2)'(s5_in_re_q) - (2 * CorrSampleW + 2)'(s5_out_re_q);
    s6_dp_im_q   <= (2 * CorrSampleW + 2)'(s5_in_im_q) - (2 * CorrSampleW + 2)'(s5_out_im_q);
    s6_de_q      <= $signed({1'b0, s5_in_pow_q}) - $signed({1'b0, s5_out_pow_q});
    s6_de_new_q  <= $signed({1'b0, s5_in_pow_q}) - $signed({1'b0, s5_mid_pow_q});
  end

  // running sums, one adder set shared by the carriers in turn
  logic signed [CorrW-1:0] sum_re_q[NumCarriers], sum_im_q[NumCarriers];
  logic [EnergyW-1:0] energy_q[NumCarriers], energy_new_q[NumCarriers];
  logic signed [CorrW-1:0] s6_sum_re_q, s6_sum_im_q;
  logic [EnergyW-1:0] s6_energy_q, s6_energy_new_q;
  logic signed [CorrW-1:0] sum_re_next, sum_im_next;
  logic [EnergyW-1:0] energy_next, energy_new_next;
  logic s5_cleared;
  logic s6_live;

  // The sums of the next sample's carrier are read a stage early, so the carrier select stays out
  // of the add. The sample in s6 cannot write that carrier, because samples of one carrier are at
  // least four clocks apart, and a clear in the read clock is taken as zero.
  assign s5_cleared = restart_q[s5_q.carrier];

  always_ff @(posedge clk_i) begin
    s6_sum_re_q     <= s5_cleared ? '0 : sum_re_q[s5_q.carrier];
    s6_sum_im_q     <= s5_cleared ? '0 : sum_im_q[s5_q.carrier];
    s6_energy_q     <= s5_cleared ? '0 : energy_q[s5_q.carrier];
    s6_energy_new_q <= s5_cleared ? '0 : energy_new_q[s5_q.carrier];
  end

  always_comb begin
    sum_re_next = s6_sum_re_q + CorrW'(s6_dp_re_q);
    sum_im_next = s6_sum_im_q + CorrW'(s6_dp_im_q);
    energy_next = s6_energy_q + EnergyW'(s6_de_q);
    energy_new_next = s6_energy_new_q + EnergyW'(s6_de_new_q);
  end

  assign s6_live = s6_q.valid && (s6_q.epoch == epoch_i[s6_q.carrier]) && !restart_q[s6_q.carrier];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCarriers; c++) begin
        sum_re_q[c] <= '0;
        sum_im_q[c] <= '0;
        energy_q[c] <= '0;
        energy_new_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumCarriers; c++) begin
        if (restart_q[c]) begin
          sum_re_q[c] <= '0;
          sum_im_q[c] <= '0;
          energy_q[c] <= '0;
          energy_new_q[c] <= '0;
        end
      end
      if (s6_live) begin
        sum_re_q[s6_q.carrier] <= sum_re_next;
        sum_im_q[s6_q.carrier] <= sum_im_next;
        energy_q[s6_q.carrier] <= energy_next;
        energy_new_q[s6_q.carrier] <= energy_new_next;
      end
    end
  end

  // normalization and threshold
  tail_t s7_q, s8_q, s9_q, s10_q, s11_q;
  logic signed [CorrW-1:0] s7_p_re_q, s7_p_im_q, s8_p_re_q, s8_p_im_q;
  logic [EnergyW-1:0] s7_e_q, s7_e_new_q, s8_e_q;
  logic [EnergyW-1:0] e_old;
  logic balanced;
  logic s8_balanced_q, s9_balanced_q, s10_balanced_q, s11_balanced_q;
  logic [4:0] s8_shift_q, s9_shift_q, s10_shift_q, s11_shift_q;
  logic s8_enough_q, s9_enough_q, s10_enough_q;
  logic signed [NormW-1:0] s9_p_re_q, s9_p_im_q, s10_p_re_q, s10_p_im_q, s11_p_re_q, s11_p_im_q;
  logic [15:0] s9_e_q;
  logic [15:0] s9_threshold_q;
  logic [2*NormW-1:0] s10_sq_re_q, s10_sq_im_q;
  logic [15:0] s10_scaled_q;
  logic [2*NormW+1:0] s11_lhs_q;
  logic [31:0] s11_rhs_q;
  logic s11_enough_q;
  logic [15:0] threshold_sel;

  // the older half must hold at least 3/8 of the newer half's energy; after silence the
  // leading edge would otherwise start early and pull the plateau center forward
  assign e_old = s7_e_q - s7_e_new_q;
  assign balanced = ({e_old, 3'b000} >= ({2'b00, s7_e_new_q, 1'b0} + {3'b000, s7_e_new_q}));

  logic [5:0] bit_len_wide;
  always_comb begin
    bit_len_wide = '0;
    for (int b = 0; b < EnergyW; b++) begin
      if (s7_e_q[b]) begin
        bit_len_wide = 6'(b + 1);
      end
    end
  end

  assign threshold_sel = threshold_i[s8_q.carrier];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_q  <= '0;
      s8_q  <= '0;
      s9_q  <= '0;
      s10_q <= '0;
      s11_q <= '0;
    end else begin
      s7_q <= s6_q;
      s7_q.valid <= s6_live;
      s8_q <= s7_q;
      s9_q <= s8_q;
      s10_q <= s9_q;
      s11_q <= s10_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s7_p_re_q <= sum_re_next;
    s7_p_im_q <= sum_im_next;
    s7_e_q <= energy_next;
    s7_e_new_q <= energy_new_next;

    s8_p_re_q <= s7_p_re_q;
    s8_p_im_q <= s7_p_im_q;
    s8_e_q <= s7_e_q;
    s8_balanced_q <= balanced;
    s9_balanced_q <= s8_balanced_q;
    s10_balanced_q <= s9_balanced_q;
    s11_balanced_q <= s10_balanced_q;
    s8_enough_q <= bit_len_wide > 6'd16;
    s8_shift_q <= bit_len_wide > 6'd16 ? 5'(bit_len_wide - 6'd16) : '0;

    s9_enough_q <= s8_enough_q;
    s9_shift_q <= s8_shift_q;
    s9_p_re_q <= NormW'(s8_p_re_q >>> s8_shift_q);
    s9_p_im_q <= NormW'(s8_p_im_q >>> s8_shift_q);
    s9_e_q <= 16'(s8_e_q >> s8_shift_q);
    s9_threshold_q <= threshold_sel;

    s10_enough_q <= s9_enough_q;
    s10_shift_q <= s9_shift_q;
    s10_p_re_q <= s9_p_re_q;
    s10_p_im_q <= s9_p_im_q;
    s10_sq_re_q <= (2 * NormW)'(s9_p_re_q * s9_p_re_q);
    s10_sq_im_q <= (2 * NormW)'(s9_p_im_q * s9_p_im_q);
    s10_scaled_q <= 16'((32'(s9_e_q) * 32'(s9_threshold_q)) >> 16);

    s11_enough_q <= s10_enough_q;
    s11_shift_q <= s10_shift_q;
    s11_p_re_q <= s10_p_re_q;
    s11_p_im_q <= s10_p_im_q;
    s11_lhs_q <= ((2 * NormW + 2)'(s10_sq_re_q) + (2 * NormW + 2)'(s10_sq_im_q)) << 2;
    s11_rhs_q <= 32'(s10_scaled_q) * 32'(s10_scaled_q);
  end

  logic s11_eligible;
  assign s11_eligible = s11_enough_q && s11_balanced_q && (s11_q.count >= CountW'(FftN - 1)) &&
      (s11_lhs_q >= (2 * NormW + 2)'(s11_rhs_q));

  // plateau runs
  typedef logic [SmoothW-1:0] smooth_t;
  typedef logic signed [SmoothW:0] smooth_diff_t;

  // |P'| < 2^16, so the filtered correlation stays within 64 (2^16 - 1) + 64
  localparam run_acc_t FracMax = run_acc_t'(2 ** (NormW + SmoothShift - 1));

  smooth_t smooth_q[NumCarriers], peak_value_q[NumCarriers];
  logic run_open_q[NumCarriers];
  logic run_cut_q [NumCarriers];
  logic [RunW-1:0] run_len_q[NumCarriers], run_last_q[NumCarriers];
  logic [6:0] quiet_q[NumCarriers];
  logic [RunW-1:0] peak_pos_q[NumCarriers];
  logic [4:0] run_shift_q[NumCarriers];
  run_acc_t frac_re_q[NumCarriers], frac_im_q[NumCarriers];
  run_acc_t peak_frac_re_q[NumCarriers], peak_frac_im_q[NumCarriers];
  logic s11_live;
  logic s11_armed;
  carrier_t rc;
  logic [RunW-1:0] next_len;
  logic [6:0] next_quiet;
  logic close_run, abandon_run;
  logic open_run, follow_run;
  logic [RunW-1:0] peak_age;

  // The run state of a carrier is read a stage early, like the running sums, so the carrier select
  // stays out of the run logic and its adders. Nothing writes that carrier in between, because its
  // samples are at least four clocks apart, and a clear in the read clock is applied to the copy.
  carrier_t early_carrier;
  logic early_cleared;
  logic s11_open_q, s11_cut_q;
  logic [RunW-1:0] s11_len_q, s11_last_q, s11_peak_pos_q;
  logic [6:0] s11_quiet_q;
  logic [4:0] s11_run_shift_q;
  run_acc_t s11_frac_re_q, s11_frac_im_q, s11_peak_frac_re_q, s11_peak_frac_im_q;
  smooth_t s11_smooth_q, s11_peak_value_q;

  assign early_carrier = s10_q.carrier;
  assign early_cleared = restart_q[early_carrier];

  always_ff @(posedge clk_i) begin
    s11_open_q         <= early_cleared ? 1'b0 : run_open_q[early_carrier];
    s11_quiet_q        <= early_cleared ? '0 : quiet_q[early_carrier];
    s11_cut_q          <= run_cut_q[early_carrier];
    s11_len_q          <= run_len_q[early_carrier];
    s11_last_q         <= run_last_q[early_carrier];
    s11_peak_pos_q     <= peak_pos_q[early_carrier];
    s11_run_shift_q    <= run_shift_q[early_carrier];
    s11_frac_re_q      <= frac_re_q[early_carrier];
    s11_frac_im_q      <= frac_im_q[early_carrier];
    s11_peak_frac_re_q <= peak_frac_re_q[early_carrier];
    s11_peak_frac_im_q <= peak_frac_im_q[early_carrier];
    s11_smooth_q       <= smooth_q[early_carrier];
    s11_peak_value_q   <= peak_value_q[early_carrier];
  end

  assign s11_live = s11_q.valid && (s11_q.epoch == epoch_i[s11_q.carrier]) &&
      !restart_q[s11_q.carrier];
  assign rc = s11_q.carrier;
  assign next_len = s11_len_q + 1'b1;
  assign s11_armed = s11_q.count >= CountW'(FftN - 1);
  assign next_quiet = (s11_open_q || (s11_quiet_q != 7'(RunGap))) ? s11_quiet_q + 1'b1 :
      s11_quiet_q;
  assign close_run = s11_open_q && !s11_eligible && (next_quiet == 7'(RunGap));
  assign abandon_run = s11_open_q && !close_run && (next_len == RunW'(RunMax));
  assign open_run = s11_live && !s11_open_q && s11_eligible;
  assign follow_run = s11_live && s11_open_q && !close_run && !abandon_run;
  assign peak_age = next_len - s11_peak_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCarriers; c++) begin
        run_open_q[c] <= 1'b0;
        run_cut_q[c]  <= 1'b0;
        run_len_q[c]  <= '0;
        run_last_q[c] <= '0;
        quiet_q[c]    <= '0;
        run_shift_q[c] <= '0;
      end
      row_o <= '0;
    end else begin
      for (int c = 0; c < NumCarriers; c++) begin
        if (restart_q[c]) begin
          run_open_q[c] <= 1'b0;
          quiet_q[c]    <= '0;
        end
      end
      row_o.valid <= s11_live;
      row_o.detect  <= s11_live && close_run && !s11_cut_q &&
          (s11_last_q >= RunW'(RunMinLast)) && (peak_age <= RunW'(PeakAgeMax));
      row_o.carrier <= s11_q.carrier;
      row_o.epoch <= s11_q.epoch;
      row_o.age <= peak_age + RunW'(PeakLag);
      row_o.acc_re <= s11_peak_frac_re_q;
      row_o.acc_im <= s11_peak_frac_im_q;
      row_o.data <= s11_q.old;
      // quiet samples since the last eligible one, counted from the end of the hold-off
      if (s11_live && s11_armed) begin
        quiet_q[rc] <= s11_eligible ? '0 : next_quiet;
      end

      if (s11_live) begin
        if (!s11_open_q) begin
          if (s11_eligible) begin
            // A run that opens before 64 quiet samples have passed may have lost its start to the
            // hold-off, even when the metric crossed a few samples after it, so it gives no center.
            run_open_q[rc]  <= 1'b1;
            run_cut_q[rc]   <= s11_quiet_q != 7'(RunGap);
            run_len_q[rc]   <= '0;
            run_last_q[rc]  <= '0;
            run_shift_q[rc] <= s11_shift_q;
          end
        end else if (close_run || abandon_run) begin
          run_open_q[rc] <= 1'b0;
        end else begin
          run_len_q[rc] <= next_len;
          if (s11_eligible) begin
            run_last_q[rc] <= next_len;
          end
        end
      end
    end
  end

  // smoothed power of the run
  logic [2*NormW-1:0] power;
  logic signed [5:0] shift_diff;
  smooth_t power_run;
  logic s12_valid_q, s12_open_q;
  carrier_t s12_carrier_q;
  logic [RunW-1:0] s12_pos_q;
  smooth_t s12_power_q;
  smooth_diff_t smooth_diff;
  logic signed [SmoothW-1:0] s12_step_q;
  smooth_t s12_smooth_q, s12_peak_value_q;
  smooth_t smooth_next;
  run_acc_t s12_frac_re_q, s12_frac_im_q, s12_frac_step_re_q, s12_frac_step_im_q;
  run_acc_t s12_frac_first_re_q, s12_frac_first_im_q;
  run_acc_t frac_re_next, frac_im_next;

  // The power is taken at the shift of the run's first sample, so that a change of the
  // normalization inside the run does not step the smoothed value.
  assign power = (2 * NormW)'(s11_lhs_q >> 2);
  // A run that is not open takes its power at its own shift. The live and eligible flags are left
  // out of the select, because the epoch compare behind them comes late from the ports.
  assign shift_diff = s11_open_q ? 6'(s11_shift_q) - 6'(s11_run_shift_q) : '0;

  assign smooth_diff = $signed({1'b0, power_run}) - $signed({1'b0, s11_smooth_q});

  // Power stays below 2^31 because |P| <= E/2 and E' < 2^16, so the unshifted power at
  // k - k_0 = 3 fits Q without saturation.
  always_comb begin
    if (shift_diff <= -6'sd3) begin
      power_run = SmoothW'(power >> 12);
    end else if (shift_diff == -6'sd2) begin
      power_run = SmoothW'(power >> 10);
    end else if (shift_diff == -6'sd1) begin
      power_run = SmoothW'(power >> 8);
    end else if (shift_diff == 6'sd0) begin
      power_run = SmoothW'(power >> 6);
    end else if (shift_diff == 6'sd1) begin
      power_run = SmoothW'(power >> 4);
    end else if (shift_diff == 6'sd2) begin
      power_run = SmoothW'(power >> 2);
    end else begin
      power_run = SmoothW'(power);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s12_valid_q   <= 1'b0;
      s12_open_q    <= 1'b0;
      s12_carrier_q <= '0;
      s12_pos_q     <= '0;
      s12_power_q   <= '0;
      s12_step_q    <= '0;
    end else begin
      s12_valid_q   <= open_run || follow_run;
      s12_open_q    <= open_run;
      s12_carrier_q <= rc;
      s12_pos_q     <= open_run ? '0 : next_len;
      s12_power_q   <= power_run;
      s12_step_q    <= SmoothW'(smooth_diff >>> SmoothShift);
    end
  end

  // The correlation for the fractional offset is filtered like the power, and held in units of
  // 2^-6 so that the step keeps its fraction. Its value at the peak leaves out the samples after
  // the plateau, whose products with the start of R bias the angle in every frame.
  always_ff @(posedge clk_i) begin
    s12_smooth_q        <= s11_smooth_q;
    s12_peak_value_q    <= s11_peak_value_q;
    s12_frac_re_q       <= s11_frac_re_q;
    s12_frac_im_q       <= s11_frac_im_q;
    s12_frac_step_re_q  <= RunAccW'(s11_p_re_q) - (s11_frac_re_q >>> SmoothShift);
    s12_frac_step_im_q  <= RunAccW'(s11_p_im_q) - (s11_frac_im_q >>> SmoothShift);
    s12_frac_first_re_q <= RunAccW'(s11_p_re_q);
    s12_frac_first_im_q <= RunAccW'(s11_p_im_q);
  end

  // The power filter opens at half the first power, near where it would stand on a rising slope.
  // The correlation filter opens one step from zero, because a run that opens late still pairs S
  // with the data before it in its first P.
  assign smooth_next  = s12_open_q ? (s12_power_q >> 1) : s12_smooth_q + s12_step_q;
  assign frac_re_next = s12_open_q ? s12_frac_first_re_q : s12_frac_re_q + s12_frac_step_re_q;
  assign frac_im_next = s12_open_q ? s12_frac_first_im_q : s12_frac_im_q + s12_frac_step_im_q;

  // the first sample of the largest smoothed power is the peak
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCarriers; c++) begin
        smooth_q[c]       <= '0;
        peak_value_q[c]   <= '0;
        peak_pos_q[c]     <= '0;
        frac_re_q[c]      <= '0;
        frac_im_q[c]      <= '0;
        peak_frac_re_q[c] <= '0;
        peak_frac_im_q[c] <= '0;
      end
    end else if (s12_valid_q) begin
      smooth_q[s12_carrier_q]  <= smooth_next;
      frac_re_q[s12_carrier_q] <= frac_re_next;
      frac_im_q[s12_carrier_q] <= frac_im_next;
      if (s12_open_q || (smooth_next > s12_peak_value_q)) begin
        peak_value_q[s12_carrier_q]   <= smooth_next;
        peak_pos_q[s12_carrier_q]     <= s12_pos_q;
        peak_frac_re_q[s12_carrier_q] <= frac_re_next;
        peak_frac_im_q[s12_carrier_q] <= frac_im_next;
      end
    end
  end

  // samples of one carrier are at least four clocks apart, which the early read of the sums needs
  logic same_in_s1, same_in_s2, same_in_s3, same_run_s11, same_run_s12;

  assign same_in_s1   = s1_q.valid && (s1_q.carrier == sample_i.carrier);
  assign same_in_s2   = s2_q.valid && (s2_q.carrier == sample_i.carrier);
  assign same_in_s3   = s3_q.valid && (s3_q.carrier == sample_i.carrier);
  assign same_run_s11 = s11_q.valid && (s11_q.carrier == s10_q.carrier);
  assign same_run_s12 = s12_valid_q && (s12_carrier_q == s10_q.carrier);

  `IW_ASSERT(sample_spacing_a, sample_i.valid |-> !(same_in_s1 || same_in_s2 || same_in_s3))
  `IW_PROVE(sample_spacing_p, !sample_i.valid || !(same_in_s1 || same_in_s2 || same_in_s3))
  `IW_ASSERT(sum_spacing_a, s6_q.valid |-> !(s5_q.valid && (s5_q.carrier == s6_q.carrier)))
  `IW_PROVE(sum_spacing_p, !s6_q.valid || !(s5_q.valid && (s5_q.carrier == s6_q.carrier)))
  `IW_ASSERT(run_spacing_a, s10_q.valid |-> !(same_run_s11 || same_run_s12))
  `IW_PROVE(run_spacing_p, !s10_q.valid || !(same_run_s11 || same_run_s12))
  `IW_ASSERT(smooth_spacing_a, !(s12_valid_q && s11_q.valid && (s11_q.carrier == s12_carrier_q)))
  `IW_ASSERT(power_bound_a, !s11_live || (power[2*NormW-1:31] == '0))
  `IW_ASSERT(
      frac_bound_a,
      !s12_valid_q || ((frac_re_next <= FracMax) && (frac_re_next >= -FracMax) && (frac_im_next <= FracMax) && (frac_im_next >= -FracMax)))
  `IW_ASSERT(ram_one_access_a, !(s1_q.valid && s2_q.valid && (s1_q.carrier == s2_q.carrier)))
  `IW_ASSERT(ram_no_clash_a, !(s1_q.valid && s3_q.valid && (s1_q.carrier == s3_q.carrier)))
  `IW_ASSERT(
      norm_bound_a,
      !s10_q.valid || !s10_enough_q || ((s10_p_re_q != NormW'(-(2 ** (NormW - 1)))) && (s10_p_im_q != NormW'(-(2 ** (NormW - 1))))))

endmodule
