module iw_chest_meas
  import iw_pkg::*;
  import iw_chest_pkg::*;
  import iw_chest_tables_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic        [NumCarriers-1:0]             restart_i,
    input  epoch_t      [NumCarriers-1:0]             epoch_i,
    input  sym_evt_t                                  start_i,
    input  sym_evt_t                                  done_i,
    input  cp_evt_t                                   cp_i,
    input  capture_t                                  capture_i,
    input  rsearch_t                                  rsearch_i,
    input  ref_sum_t                                  ref_sum_i,
    output sym_done_t                                 done_o,
    output rsearch_t                                  rsearch_o,
    output track_meas_t                               meas_o,
    output logic        [NumCarriers-1:0][NoiseW-1:0] noise_var_o
);

  `include "iw_assert.svh"

  localparam int unsigned ProductW = 2 * SampleW + 1;
  localparam int unsigned FifoDepth = 4;
  localparam logic signed [17:0] RefDelayGain = 18'sd87381;
  localparam logic signed [11:0] SlopeGain = 12'sd706;

  // The products enter the cordic whole with guard fraction bits, and the band sums are
  // vectored unshifted, so the width holds sixteen products after two cordic gains.
  localparam int unsigned GuardW = 2;
  localparam int unsigned MeasW = ProductW + 5 + GuardW;
  localparam int unsigned AccW = MeasW;

  // The energy sums are scaled by the gain of the two passes, K^2 / 2 = 1.35590967344, so that the
  // noise term is taken in cordic units. The constant is held to 40 fraction bits and applied
  // with ScaleFrac of them, one bit per clock while the band sums are vectored, so its rounding
  // stays below one product LSB for energy sums below 2^ScaleFrac.
  localparam logic [40:0] GainSquareHalf = 41'd1490838452164;
  localparam int unsigned ScaleFrac = EnergyW - 6;
  localparam logic [40:0] ScaleRound = 41'(1) << (39 - ScaleFrac);
  localparam logic [40:0] ScaleGainWide = (GainSquareHalf + ScaleRound) >> (40 - ScaleFrac);
  localparam logic [ScaleFrac:0] ScaleGain = ScaleGainWide[ScaleFrac:0];
  localparam int unsigned ScaleStepW = $clog2(ScaleFrac + 2);
  localparam int unsigned EnergySumW = EnergyW + 1;
  localparam int unsigned ScaleW = EnergySumW + GuardW + 2;

  // coherence tests, 2 |S| > 9 / 16 (E_n + E_(n-1)) and the same per band
  localparam logic [3:0] CoherentNum = 4'd9;

  // 2 / K^2 at 16 fraction bits, for the noise term only, split in two bytes
  localparam logic [15:0] NoiseGain = 16'd48334;
  localparam logic [7:0] NoiseGainHigh = NoiseGain[15:8];
  localparam logic [7:0] NoiseGainLow = NoiseGain[7:0];
  localparam int unsigned NoiseProductW = ScaleW + 8;
  localparam int unsigned NoiseShift = 16 + GuardW + 5;
  localparam logic [NoiseProductW+8:0] NoiseRound = (NoiseProductW + 9)'(1) << (NoiseShift - 1);

  // per carrier: previous stored symbol and averages
  typedef struct packed {
    logic valid;
    logic is_ref;
    logic [FrameW-1:0] frame;
    logic [DataIdxW-1:0] data_index;
    logic signed [WinOffW-1:0] win_offset;
    logic signed [WinOffW-1:0] track;
    phase_t phase;
    logic [EnergyW-1:0] energy_upper;
    logic [EnergyW-1:0] energy_lower;
    logic [SegW-1:0] seg;
  } prev_t;

  prev_t prev_q[NumCarriers];
  place_t place_q[NumCarriers][2];
  logic [NumCarriers-1:0] ref_ok_q;
  logic [NoiseW+1:0] noise_q[NumCarriers];
  logic [NumCarriers-1:0] noise_fresh_q;
  logic [NumCarriers-1:0] coherent_last_q;
  logic [NumCarriers-1:0] bands_last_q;

  logic done_pending_q;

  // symbol being written
  sym_info_t cur_q;
  logic cur_live_q;
  logic pair_q, pair_ref_q;
  logic signed [WinOffW-1:0] dwin_q;
  logic [EnergyW-1:0] energy_upper_q, energy_lower_q;
  logic signed [AccW-1:0] upper_re_q, upper_im_q, lower_re_q, lower_im_q;

  prev_t start_prev;
  sym_info_t start_info;
  logic start_live;

  assign start_info = start_i.info;
  assign start_prev = prev_q[start_info.carrier];
  assign start_live = start_i.valid && (start_info.epoch == epoch_i[start_info.carrier]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= '0;
      cur_live_q <= 1'b0;
      pair_q <= 1'b0;
      pair_ref_q <= 1'b0;
      dwin_q <= '0;
    end else begin
      if (start_live) begin
        cur_q <= start_info;
        cur_live_q <= 1'b1;
        dwin_q <= start_info.win_offset - start_prev.win_offset;
        pair_ref_q <= start_info.data_index == '0;
        if (start_info.kind != SymD || !start_prev.valid || (start_prev.frame != start_info.frame)) begin
          pair_q <= 1'b0;
        end else if (start_info.data_index == '0) begin
          pair_q <= start_prev.is_ref && ref_ok_q[start_info.carrier];
        end else begin
          pair_q <= !start_prev.is_ref && (start_prev.data_index == start_info.data_index - 1'b1);
        end
      end
      if (cur_live_q && restart_i[cur_q.carrier]) begin
        cur_live_q <= 1'b0;
      end
    end
  end

  // continual pilot store: per carrier the previous pilots at set 5 and the r capture at
  // sets 0 to 4 (shifts -4 to 4), so that every carrier keeps its own capture
  localparam logic [2:0] PrevSet = 3'd5;

  logic store_we, store_re;
  logic [StoreAddrW-1:0] store_waddr, store_raddr;
  cplx_t store_wdata, store_rdata;

  iw_ram_2p #(
      .Depth(2 ** StoreAddrW),
      .Width($bits(cplx_t))
  ) u_store_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (store_we),
      .waddr_i(store_waddr),
      .wdata_i(store_wdata),
      .re_i   (store_re),
      .raddr_i(store_raddr),
      .rdata_o(store_rdata)
  );

  // continual pilot pipeline: read previous, register, products, angle
  logic cp1_valid_q, cpr_valid_q, cp2_valid_q;
  logic [3:0] cp1_index_q, cpr_index_q, cp2_index_q;
  cplx_t cp1_data_q, cpr_data_q, cpr_prev_q;
  logic signed [ProductW-1:0] cp2_rr_q, cp2_ii_q, cp2_ir_q, cp2_ri_q;
  logic [ProductW-1:0] cp2_energy_q;
  logic signed [25:0] cp2_ramp_q;
  logic cp_take;
  logic cp_write;

  assign cp_take  = cp_i.valid && cur_live_q;
  assign cp_write = cp1_valid_q && cur_live_q;

  // the six products of a pilot share one multiplier, because continual pilots are at
  // least 39 bins apart. step k selects the operands of product k, product k - 1 is
  // taken from registered operands, and the last step adds the two energy terms
  localparam logic [3:0] MulSteps = 4'd8;

  logic [3:0] mul_step_q;
  logic mul_busy;
  logic signed [SampleW-1:0] mul_a, mul_b, mul_a_q, mul_b_q;
  logic signed [ProductW-1:0] mul_product;
  logic signed [ProductW-1:0] energy_re_q, energy_im_q;

  assign mul_busy = mul_step_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cp1_valid_q <= 1'b0;
      cpr_valid_q <= 1'b0;
      cp2_valid_q <= 1'b0;
      mul_step_q  <= '0;
    end else begin
      cp1_valid_q <= cp_take;
      cpr_valid_q <= cp1_valid_q && cur_live_q;
      cp2_valid_q <= (mul_step_q == MulSteps) && cur_live_q;
      if (cpr_valid_q && cur_live_q) begin
        mul_step_q <= 4'd1;
      end else if (mul_step_q == MulSteps || !cur_live_q) begin
        mul_step_q <= '0;
      end else if (mul_busy) begin
        mul_step_q <= mul_step_q + 1'b1;
      end
    end
  end

  always_comb begin
    case (mul_step_q)
      4'd1: begin
        mul_a = cpr_data_q.re;
        mul_b = cpr_prev_q.re;
      end
      4'd2: begin
        mul_a = cpr_data_q.im;
        mul_b = cpr_prev_q.im;
      end
      4'd3: begin
        mul_a = cpr_data_q.im;
        mul_b = cpr_prev_q.re;
      end
      4'd4: begin
        mul_a = cpr_data_q.re;
        mul_b = cpr_prev_q.im;
      end
      4'd5: begin
        mul_a = cpr_data_q.re;
        mul_b = cpr_data_q.re;
      end
      default: begin
        mul_a = cpr_data_q.im;
        mul_b = cpr_data_q.im;
      end
    endcase
  end

  assign mul_product = ProductW'(mul_a_q) * ProductW'(mul_b_q);

  logic signed [10:0] cpr_k;
  assign cpr_k = 11'(ContPilotV[cpr_index_q]) - 11'sd384;

  // the macro read is registered before the products, for its output delay
  always_ff @(posedge clk_i) begin
    cp1_index_q <= cp_i.index;
    cp1_data_q  <= cp_i.data;
    if (cp1_valid_q) begin
      cpr_index_q <= cp1_index_q;
      cpr_data_q  <= cp1_data_q;
      cpr_prev_q  <= store_rdata;
    end
    if (cpr_valid_q) begin
      cp2_index_q <= cpr_index_q;
      cp2_ramp_q  <= 26'(cpr_k) * 26'(dwin_q);
    end
    mul_a_q <= mul_a;
    mul_b_q <= mul_b;
    case (mul_step_q)
      4'd2: cp2_rr_q <= mul_product;
      4'd3: cp2_ii_q <= mul_product;
      4'd4: cp2_ir_q <= mul_product;
      4'd5: cp2_ri_q <= mul_product;
      4'd6: energy_re_q <= mul_product;
      4'd7: energy_im_q <= mul_product;
      4'd8: cp2_energy_q <= ProductW'(energy_re_q + energy_im_q);
      default: ;
    endcase
  end

  // copy of the chosen r capture into the previous pilots
  logic copy_active_q;
  logic [4:0] copy_step_q;
  logic copy_read_q;
  logic [3:0] copy_index_q;
  carrier_t copy_carrier_q;
  logic [2:0] copy_set_q;
  logic copy_hold_q;
  logic [3:0] copy_hold_index_q;
  cplx_t copy_hold_data_q;
  logic copy_go;
  logic copy_write;

  // one write port: capture and current pilots first, a copy word that meets them waits
  // in the hold register, and no copy read is issued while the hold register is full
  assign copy_write = (copy_read_q || copy_hold_q) && !capture_i.valid && !cp_write;
  assign copy_go = copy_active_q && !cp_take && !copy_hold_q && !(copy_read_q && !copy_write) &&
                   (copy_step_q < 5'd16);

  always_comb begin
    store_we = 1'b1;
    store_waddr = {cur_q.carrier, PrevSet, cp1_index_q};
    store_wdata = cp1_data_q;
    if (capture_i.valid) begin
      store_waddr = {cur_q.carrier, capture_i.addr};
      store_wdata = capture_i.data;
    end else if (cp_write) begin
      store_waddr = {cur_q.carrier, PrevSet, cp1_index_q};
      store_wdata = cp1_data_q;
    end else if (copy_hold_q) begin
      store_waddr = {copy_carrier_q, PrevSet, copy_hold_index_q};
      store_wdata = copy_hold_data_q;
    end else if (copy_read_q) begin
      store_waddr = {copy_carrier_q, PrevSet, copy_index_q};
      store_wdata = store_rdata;
    end else begin
      store_we = 1'b0;
    end
  end

  assign store_re = cp_take || copy_go;
  assign store_raddr = cp_take ? {cur_q.carrier, PrevSet, cp_i.index} :
                                 {copy_carrier_q, copy_set_q, copy_step_q[3:0]};

  // the result may come before r's done event is through, so it waits for it
  rsearch_t rsearch_q;
  logic rsearch_take;
  logic rsearch_live;
  logic [BinShiftW:0] shift_offset;
  prev_t rsearch_prev;

  assign rsearch_take = rsearch_q.valid && !done_pending_q && !done_i.valid;
  assign rsearch_prev = prev_q[rsearch_q.carrier];
  assign shift_offset = (BinShiftW + 1)'(rsearch_q.shift) + (BinShiftW + 1)'(4);
  assign rsearch_live = rsearch_take && rsearch_q.pass &&
                        (rsearch_q.epoch == epoch_i[rsearch_q.carrier]) && rsearch_prev.valid &&
                        rsearch_prev.is_ref && (rsearch_prev.frame == rsearch_q.frame) &&
                        !shift_offset[0] && (shift_offset <= (BinShiftW + 1)'(8));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsearch_q <= '0;
      rsearch_o <= '0;
    end else begin
      rsearch_o <= rsearch_q;
      rsearch_o.valid <= rsearch_take;
      rsearch_o.pass <= rsearch_live;
      if (rsearch_i.valid) begin
        rsearch_q <= rsearch_i;
      end else if (rsearch_take) begin
        rsearch_q.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_active_q <= 1'b0;
      copy_step_q <= '0;
      copy_read_q <= 1'b0;
      copy_index_q <= '0;
      copy_carrier_q <= '0;
      copy_set_q <= '0;
      copy_hold_q <= 1'b0;
    end else begin
      copy_read_q  <= copy_go;
      copy_index_q <= copy_step_q[3:0];
      if (copy_read_q && !copy_write) begin
        copy_hold_q <= 1'b1;
      end else if (copy_hold_q && copy_write) begin
        copy_hold_q <= 1'b0;
      end
      if (rsearch_live) begin
        copy_active_q <= 1'b1;
        copy_step_q <= '0;
        copy_carrier_q <= rsearch_q.carrier;
        copy_set_q <= 3'(shift_offset >> 1);
      end else if (copy_go) begin
        copy_step_q <= copy_step_q + 1'b1;
      end else if (copy_active_q && (copy_step_q == 5'd16) && !copy_read_q && !copy_hold_q) begin
        copy_active_q <= 1'b0;
      end
      if (copy_active_q && restart_i[copy_carrier_q]) begin
        copy_active_q <= 1'b0;
        copy_hold_q   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_read_q && !copy_write) begin
      copy_hold_index_q <= copy_index_q;
      copy_hold_data_q  <= store_rdata;
    end
  end

  logic copy_finish;
  assign copy_finish = copy_active_q && (copy_step_q == 5'd16) && !copy_read_q && !copy_hold_q &&
                       !restart_i[copy_carrier_q];

  // rotation requests
  typedef struct packed {
    logic upper;
    logic signed [ProductW-1:0] re;
    logic signed [ProductW-1:0] im;
    phase_t angle;
  } rot_req_t;

  rot_req_t fifo_q[FifoDepth];
  logic [2:0] fifo_count_q;
  logic fifo_push, fifo_pop;
  rot_req_t fifo_in;
  logic [1:0] fifo_slot;
  assign fifo_slot = 2'(fifo_count_q - 3'(fifo_pop));
  assign fifo_push = cp2_valid_q && pair_q;
  assign fifo_in.upper = cp2_index_q[3];
  assign fifo_in.re = cp2_rr_q + cp2_ii_q;
  assign fifo_in.im = cp2_ir_q - cp2_ri_q;
  assign fifo_in.angle = phase_t'(-((cp2_ramp_q + 26'sd2) >>> 2)) +
                         (pair_ref_q ? phase_t'(ContPilotRho[cp2_index_q]) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_count_q   <= '0;
      energy_upper_q <= '0;
      energy_lower_q <= '0;
    end else begin
      fifo_count_q <= fifo_count_q + 3'(fifo_push) - 3'(fifo_pop);
      if (start_live) begin
        energy_upper_q <= '0;
        energy_lower_q <= '0;
      end else if (cp2_valid_q && cp2_index_q[3]) begin
        energy_upper_q <= energy_upper_q + EnergyW'(cp2_energy_q);
      end else if (cp2_valid_q) begin
        energy_lower_q <= energy_lower_q + EnergyW'(cp2_energy_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) begin
      for (int f = 0; f < FifoDepth - 1; f++) begin
        fifo_q[f] <= fifo_q[f+1];
      end
    end
    if (fifo_push) begin
      fifo_q[fifo_slot] <= fifo_in;
    end
  end

  // shared cordic
  typedef enum logic [3:0] {
    StIdle,
    StRotate,
    StVectorUpper,
    StVectorLower,
    StVectorSum,
    StFinish,
    StFinish2,
    StFinish3,
    StVectorRef,
    StRefOut
  } state_e;

  state_e state_q, state_d;
  logic cordic_start, cordic_vector, cordic_busy, cordic_done;
  logic signed [MeasW-1:0] cordic_x, cordic_y, cordic_x_out, cordic_y_out;
  logic [15:0] cordic_angle, cordic_angle_out;

  iw_chest_cordic_iter #(
      .Width(MeasW)
  ) u_cordic (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (cordic_start),
      .vector_i(cordic_vector),
      .x_i     (cordic_x),
      .y_i     (cordic_y),
      .angle_i (cordic_angle),
      .busy_o  (cordic_busy),
      .done_o  (cordic_done),
      .x_o     (cordic_x_out),
      .y_o     (cordic_y_out),
      .angle_o (cordic_angle_out)
  );

  sym_info_t done_info_q;
  ref_sum_t ref_pending_q;
  logic rotate_upper_q;
  phase_t angle_upper_q, angle_lower_q, angle_sum_q;
  logic signed [AccW-1:0] sum_total_re, sum_total_im;
  logic [ScaleW-1:0] scale_upper_q;
  logic [ScaleW-1:0] scale_lower_q;
  logic [ScaleW-1:0] scale_total_q;
  logic signed [MeasW-1:0] magnitude_upper_q, magnitude_lower_q;
  logic signed [ScaleW:0] noise_term_q;
  logic coherent_q;
  logic upper_coherent_q, lower_coherent_q;

  // coherence test, the magnitude against 9 / 16 of the scaled energy sum
  function automatic logic coherent(logic signed [MeasW-1:0] magnitude, logic [ScaleW-1:0] scaled);
    logic [ScaleW-1:0] floor_value;
    floor_value = ScaleW'(((ScaleW + 4)'(scaled) * (ScaleW + 4)'(CoherentNum)) >> 4);
    return (ScaleW + 1)'(magnitude) > signed'({1'b0, floor_value});
  endfunction

  assign sum_total_re = upper_re_q + lower_re_q;
  assign sum_total_im = upper_im_q + lower_im_q;
  assign fifo_pop = (state_q == StIdle) && (fifo_count_q != '0);

  always_comb begin
    state_d = state_q;
    cordic_start = 1'b0;
    cordic_vector = 1'b0;
    cordic_x = '0;
    cordic_y = '0;
    cordic_angle = '0;
    case (state_q)
      StIdle: begin
        if (fifo_count_q != '0) begin
          cordic_start = 1'b1;
          cordic_x = MeasW'(fifo_q[0].re) <<< GuardW;
          cordic_y = MeasW'(fifo_q[0].im) <<< GuardW;
          cordic_angle = fifo_q[0].angle;
          state_d = StRotate;
        end else if (done_pending_q && !cp1_valid_q && !cpr_valid_q && !mul_busy && !cp2_valid_q) begin
          if (pair_q && (done_info_q.kind == SymD)) begin
            cordic_start = 1'b1;
            cordic_vector = 1'b1;
            cordic_x = upper_re_q;
            cordic_y = upper_im_q;
            state_d = StVectorUpper;
          end else begin
            state_d = StFinish;
          end
        end else if (ref_pending_q.valid && !done_pending_q) begin
          cordic_start = 1'b1;
          cordic_vector = 1'b1;
          cordic_x = MeasW'(ref_pending_q.re);
          cordic_y = MeasW'(ref_pending_q.im);
          state_d = StVectorRef;
        end
      end
      StRotate: begin
        if (cordic_done) begin
          state_d = StIdle;
        end
      end
      StVectorUpper: begin
        if (cordic_done) begin
          cordic_start = 1'b1;
          cordic_vector = 1'b1;
          cordic_x = lower_re_q;
          cordic_y = lower_im_q;
          state_d = StVectorLower;
        end
      end
      StVectorLower: begin
        if (cordic_done) begin
          cordic_start = 1'b1;
          cordic_vector = 1'b1;
          cordic_x = sum_total_re;
          cordic_y = sum_total_im;
          state_d = StVectorSum;
        end
      end
      StVectorSum: begin
        if (cordic_done) begin
          state_d = StFinish;
        end
      end
      StFinish:  state_d = StFinish2;
      StFinish2: state_d = StFinish3;
      StFinish3: state_d = StIdle;
      StVectorRef: begin
        if (cordic_done) begin
          state_d = StRefOut;
        end
      end
      StRefOut:  state_d = StIdle;
      default:   state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // rotated products into the band sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_re_q <= '0;
      upper_im_q <= '0;
      lower_re_q <= '0;
      lower_im_q <= '0;
      rotate_upper_q <= 1'b0;
    end else begin
      if (fifo_pop) begin
        rotate_upper_q <= fifo_q[0].upper;
      end
      if (start_live) begin
        upper_re_q <= '0;
        upper_im_q <= '0;
        lower_re_q <= '0;
        lower_im_q <= '0;
      end else if (state_q == StRotate && cordic_done) begin
        if (rotate_upper_q) begin
          upper_re_q <= upper_re_q + cordic_x_out;
          upper_im_q <= upper_im_q + cordic_y_out;
        end else begin
          lower_re_q <= lower_re_q + cordic_x_out;
          lower_im_q <= lower_im_q + cordic_y_out;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cordic_done) begin
      case (state_q)
        StVectorUpper: begin
          angle_upper_q <= cordic_angle_out;
          magnitude_upper_q <= cordic_x_out;
        end
        StVectorLower: begin
          angle_lower_q <= cordic_angle_out;
          magnitude_lower_q <= cordic_x_out;
        end
        StVectorSum: begin
          angle_sum_q <= cordic_angle_out;
          noise_term_q <= signed'({1'b0, scale_total_q}) - (ScaleW + 1)'(cordic_x_out);
          coherent_q <= coherent(cordic_x_out, scale_total_q);
          upper_coherent_q <= coherent(magnitude_upper_q, scale_upper_q);
          lower_coherent_q <= coherent(magnitude_lower_q, scale_lower_q);
        end
        StVectorRef: angle_sum_q <= cordic_angle_out;
        default: ;
      endcase
    end
  end

  // done events wait for the measurement of their symbol
  logic done_live;
  assign done_live = done_i.valid && (done_i.info.epoch == epoch_i[done_i.info.carrier]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pending_q <= 1'b0;
      done_info_q <= '0;
      ref_pending_q <= '0;
    end else begin
      if (done_live) begin
        done_pending_q <= 1'b1;
        done_info_q <= done_i.info;
      end else if (state_q == StFinish3) begin
        done_pending_q <= 1'b0;
      end
      if (done_pending_q && restart_i[done_info_q.carrier] && (state_q == StIdle)) begin
        done_pending_q <= 1'b0;
      end
      if (ref_sum_i.valid) begin
        ref_pending_q <= ref_sum_i;
      end else if (state_q == StRefOut) begin
        ref_pending_q.valid <= 1'b0;
      end
    end
  end

  // finish: loop increment, delay, cumulative phase, noise
  prev_t done_prev;
  logic measured;
  logic coherent_pair;
  logic bands_pair;
  logic sent;
  logic delay_sent;
  logic signed [WinOffW-1:0] offset_step;
  logic signed [WinOffW-WinOffFracW-1:0] whole_step;
  logic signed [11:0] distance;
  logic signed [16:0] shift_distance_q;
  logic signed [28:0] slope_product_q;
  logic [ScaleW-1:0] noise_positive;
  logic [NoiseProductW-1:0] noise_high_q, noise_low_q;
  logic [NoiseProductW+8:0] noise_product;
  logic [NoiseW+1:0] pair_noise_q;
  logic [NoiseW+1:0] noise_old_q;
  phase_t phase_now;
  phase_t slope;
  logic signed [WinOffW-1:0] delay_now;
  logic signed [WinOffW-1:0] track_now;

  assign done_prev = prev_q[done_info_q.carrier];

  // band energy sums times K^2 / 2, lsb first, while the band sums are vectored
  logic [EnergySumW-1:0] scale_energy_upper_q, scale_energy_lower_q;
  logic [ScaleStepW-1:0] scale_step_q;
  logic scale_total_next_q;
  logic scale_busy;
  logic scale_start;
  logic scale_end;
  logic scale_bit;
  logic [ScaleW-1:0] scale_addend_upper, scale_addend_lower;
  logic unbalanced;
  logic unbalanced_q;

  assign scale_busy = scale_step_q != '0;
  assign scale_start = (state_q == StIdle) && (state_d == StVectorUpper);
  assign scale_end = scale_step_q == ScaleStepW'(ScaleFrac + 1);
  assign scale_bit = ScaleGain[scale_step_q-1'b1];
  assign scale_addend_upper = scale_bit ? (ScaleW'(scale_energy_upper_q) << (GuardW + 1)) : '0;
  assign scale_addend_lower = scale_bit ? (ScaleW'(scale_energy_lower_q) << (GuardW + 1)) : '0;

  // fade edge, one energy more than twice the other. A symbol's energy is below 2^36, so the
  // doubled sum keeps its top bit.
  logic [EnergySumW-1:0] energy_now, energy_before;
  assign energy_now = EnergySumW'(energy_upper_q) + EnergySumW'(energy_lower_q);
  assign energy_before = EnergySumW'(done_prev.energy_upper) + EnergySumW'(done_prev.energy_lower);
  assign unbalanced = (energy_now > (energy_before << 1)) || (energy_before > (energy_now << 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_step_q <= '0;
      scale_total_next_q <= 1'b0;
    end else begin
      scale_total_next_q <= scale_end;
      if (scale_start) begin
        scale_step_q <= ScaleStepW'(1);
      end else if (scale_end) begin
        scale_step_q <= '0;
      end else if (scale_busy) begin
        scale_step_q <= scale_step_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_start) begin
      scale_energy_upper_q <= EnergySumW'(energy_upper_q) + EnergySumW'(done_prev.energy_upper);
      scale_energy_lower_q <= EnergySumW'(energy_lower_q) + EnergySumW'(done_prev.energy_lower);
      scale_upper_q <= '0;
      scale_lower_q <= '0;
    end else if (scale_busy) begin
      scale_upper_q <= (scale_upper_q + scale_addend_upper) >> 1;
      scale_lower_q <= (scale_lower_q + scale_addend_lower) >> 1;
    end
    if (scale_total_next_q) begin
      scale_total_q <= scale_upper_q + scale_lower_q;
    end
    if (state_q == StFinish) begin
      unbalanced_q <= unbalanced;
    end
  end

  // Interpolation takes this pair's tests alone. meas_o also needs the carrier's previous
  // measured pair to have passed, because noise alone passes a single test now and then.
  assign measured = pair_q && (done_info_q.kind == SymD);
  assign coherent_pair = measured && coherent_q;
  assign bands_pair = upper_coherent_q && lower_coherent_q;
  assign sent = coherent_pair && coherent_last_q[done_info_q.carrier];
  assign delay_sent = bands_pair && bands_last_q[done_info_q.carrier];
  // The window offsets wrap at 256 samples and carry the drift fraction, so their difference is
  // taken modulo 2^16 and rounded to whole samples. The drift between two symbols stays far below
  // half a sample, so the rounded step is the number of samples slipped.
  assign offset_step = done_info_q.win_offset - done_prev.win_offset;
  assign whole_step = 8'((offset_step + WinOffW'(1 << (WinOffFracW - 1))) >>> WinOffFracW);
  assign distance = 12'sd1152 + 12'(whole_step);
  assign slope = angle_upper_q - angle_lower_q;
  assign delay_now = WinOffW'((slope_product_q + 29'sd32768) >>> 16);

  // noise term back from cordic units, 2 / K^2 and the 32 of the average, rounded
  assign noise_positive = noise_term_q[ScaleW] ? '0 : ScaleW'(noise_term_q);
  assign noise_product = ((NoiseProductW + 9)'(noise_high_q) << 8) +
                         (NoiseProductW + 9)'(noise_low_q) + NoiseRound;

  always_ff @(posedge clk_i) begin
    if (state_q == StFinish) begin
      shift_distance_q <= 17'(done_info_q.bin_shift) * 17'(distance);
      slope_product_q <= 29'(signed'(slope)) * 29'(SlopeGain);
      // the product is split in two bytes and summed in StFinish2, to keep the full multiply
      // out of a single clock
      noise_high_q <= NoiseProductW'(noise_positive) * NoiseProductW'(NoiseGainHigh);
      noise_low_q <= NoiseProductW'(noise_positive) * NoiseProductW'(NoiseGainLow);
    end
    if (state_q == StFinish2) begin
      pair_noise_q <= (NoiseW + 2)'(noise_product >> NoiseShift);
      // a restart in this clock zeroes the average but also sets noise_fresh_q, so the copy
      // taken here is never used stale
      noise_old_q  <= noise_q[done_info_q.carrier];
    end
  end

  // The tracked offset adds the measured delay change, so the pilots follow the signal's drift.
  // A pair that fails the coherence test takes the known bin-shift turn, and the delay change
  // is added only when both bands pass, because a band of noise alone gives a random slope.
  always_comb begin
    if (coherent_pair) begin
      phase_now = done_prev.phase + angle_sum_q;
      track_now = done_prev.track + done_info_q.win_offset - done_prev.win_offset +
                  (bands_pair ? delay_now : '0);
    end else if (measured) begin
      phase_now = done_prev.phase + phase_t'(shift_distance_q <<< 6);
      track_now = done_prev.track + done_info_q.win_offset - done_prev.win_offset;
    end else if (done_info_q.kind == SymD && done_info_q.data_index != '0 && done_prev.valid &&
                 done_prev.frame == done_info_q.frame) begin
      phase_now = done_prev.phase;
      track_now = done_prev.track + done_info_q.win_offset - done_prev.win_offset;
    end else begin
      phase_now = '0;
      track_now = done_info_q.win_offset;
    end
  end

  // gap count: one more after each run of missing symbols in the frame
  logic prev_in_frame;
  logic prev_adjacent;
  logic [SegW-1:0] seg_now;

  assign prev_in_frame = done_prev.valid && (done_prev.frame == done_info_q.frame);
  assign prev_adjacent = (done_info_q.data_index == '0) ? done_prev.is_ref :
      (!done_prev.is_ref && (done_prev.data_index == done_info_q.data_index - 1'b1));

  always_comb begin
    if (done_info_q.kind != SymD) begin
      seg_now = '0;
    end else if (prev_in_frame) begin
      seg_now = done_prev.seg + SegW'(!prev_adjacent);
    end else begin
      seg_now = SegW'(1);
    end
  end

  logic finish;
  logic noise_update;
  logic signed [NoiseW+2:0] noise_step;
  logic signed [NoiseW+2:0] noise_delta;
  logic signed [NoiseW+2:0] noise_next;
  assign finish = (state_q == StFinish3) && (done_info_q.epoch == epoch_i[done_info_q.carrier]) &&
                  !restart_i[done_info_q.carrier];
  // a failed pair whose energies differ by more than two straddles a fade edge
  assign noise_update = finish && measured && !(done_info_q.data_index == '0) &&
                        !(!coherent_q && unbalanced_q);
  assign noise_step = (NoiseW + 3)'(pair_noise_q) - (NoiseW + 3)'(noise_old_q) + (NoiseW + 3)'(8);
  assign noise_delta = noise_step >>> 4;
  assign noise_next = signed'({1'b0, noise_old_q}) + noise_delta;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCarriers; c++) begin
        prev_q[c]  <= '0;
        noise_q[c] <= '0;
      end
      ref_ok_q <= '0;
      noise_fresh_q <= '1;
      coherent_last_q <= '1;
      bands_last_q <= '1;
    end else begin
      if (start_live && start_info.kind == SymR) begin
        ref_ok_q[start_info.carrier] <= 1'b0;
      end
      if (copy_finish) begin
        ref_ok_q[copy_carrier_q] <= 1'b1;
      end
      if (finish && done_info_q.kind != SymS) begin
        prev_q[done_info_q.carrier].valid <= 1'b1;
        prev_q[done_info_q.carrier].is_ref <= done_info_q.kind == SymR;
        prev_q[done_info_q.carrier].frame <= done_info_q.frame;
        prev_q[done_info_q.carrier].data_index <= done_info_q.data_index;
        prev_q[done_info_q.carrier].win_offset <= done_info_q.win_offset;
        prev_q[done_info_q.carrier].track <= track_now;
        prev_q[done_info_q.carrier].phase <= phase_now;
        prev_q[done_info_q.carrier].energy_upper <= energy_upper_q;
        prev_q[done_info_q.carrier].energy_lower <= energy_lower_q;
        prev_q[done_info_q.carrier].seg <= seg_now;
      end
      if (finish && measured) begin
        coherent_last_q[done_info_q.carrier] <= coherent_q;
        bands_last_q[done_info_q.carrier] <= bands_pair;
      end
      if (noise_update) begin
        noise_fresh_q[done_info_q.carrier] <= 1'b0;
        if (noise_fresh_q[done_info_q.carrier]) begin
          noise_q[done_info_q.carrier] <= pair_noise_q;
        end else begin
          noise_q[done_info_q.carrier] <= (NoiseW + 2)'(noise_next);
        end
      end
      for (int c = 0; c < NumCarriers; c++) begin
        if (restart_i[c]) begin
          prev_q[c].valid <= 1'b0;
          ref_ok_q[c] <= 1'b0;
          noise_q[c] <= '0;
          noise_fresh_q[c] <= 1'b1;
          coherent_last_q[c] <= 1'b1;
          bands_last_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      noise_var_o[c] = (noise_q[c] > (NoiseW + 2)'({NoiseW{1'b1}})) ? '1 : NoiseW'(noise_q[c]);
    end
  end

  // outputs
  logic signed [34:0] ref_delay_product;
  logic signed [18:0] ref_delay;
  assign ref_delay_product = 35'(signed'(angle_sum_q)) * 35'(RefDelayGain);
  assign ref_delay = 19'((ref_delay_product + 35'sd32768) >>> 16);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= '0;
      meas_o <= '0;
    end else begin
      done_o.valid <= finish;
      done_o.info <= done_info_q;
      done_o.info.win_offset <= track_now;
      done_o.phase <= phase_now;
      done_o.seg <= seg_now;
      meas_o <= '0;
      if (finish && sent) begin
        meas_o.valid <= 1'b1;
        meas_o.carrier <= done_info_q.carrier;
        meas_o.epoch <= done_info_q.epoch;
        meas_o.from_ref <= 1'b0;
        meas_o.phase_inc <= angle_sum_q - phase_t'(shift_distance_q <<< 6);
        meas_o.delay <= delay_sent ? delay_now : '0;
      end else if ((state_q == StRefOut) && (ref_pending_q.epoch == epoch_i[ref_pending_q.carrier])) begin
        meas_o.valid <= 1'b1;
        meas_o.carrier <= ref_pending_q.carrier;
        meas_o.epoch <= ref_pending_q.epoch;
        meas_o.from_ref <= 1'b1;
        meas_o.phase_inc <= '0;
        if (ref_delay > 19'sd32767) begin
          meas_o.delay <= 16'sh7fff;
        end else if (ref_delay < -19'sd32768) begin
          meas_o.delay <= 16'sh8000;
        end else begin
          meas_o.delay <= WinOffW'(ref_delay);
        end
      end
      done_o.place[0] <= place_q[done_info_q.carrier][0];
      done_o.place[1] <= place_q[done_info_q.carrier][1];
    end
  end

  // placement of a window from r, kept when r's from_ref pulse is sent
  logic ref_out_live;
  logic signed [WinOffW-1:0] ref_delay_sent;

  assign ref_out_live = (state_q == StRefOut) &&
                        (ref_pending_q.epoch == epoch_i[ref_pending_q.carrier]);

  always_comb begin
    if (ref_delay > 19'sd32767) begin
      ref_delay_sent = 16'sh7fff;
    end else if (ref_delay < -19'sd32768) begin
      ref_delay_sent = 16'sh8000;
    end else begin
      ref_delay_sent = WinOffW'(ref_delay);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCarriers; c++) begin
        place_q[c][0] <= '0;
        place_q[c][1] <= '0;
      end
    end else begin
      if (ref_out_live) begin
        place_q[ref_pending_q.carrier][ref_pending_q.frame[0]] <= '{
            valid: 1'b1,
            frame: ref_pending_q.frame,
            offset: ref_pending_q.win_offset - ref_delay_sent - WinOffW'(16 << WinOffFracW)
        };
      end
      for (int c = 0; c < NumCarriers; c++) begin
        if (restart_i[c]) begin
          place_q[c][0].valid <= 1'b0;
          place_q[c][1].valid <= 1'b0;
        end
      end
    end
  end

  // restart margins. A restart of the pending carrier clears the pending flag while the
  // measurement states go on, so they rely on the next done event coming after them (symbol
  // length) and on at most one restart of the carrier meanwhile (restart spacing), which a
  // one-bit epoch already tells apart (epoch width). A measurement lasts at most the pilot
  // products, a full rotation queue, a reference pass and its own three passes.
  localparam int unsigned PassClocks = 2 * CordicIter + 2;
  localparam int unsigned MeasureClocks = 32'(MulSteps) + 3 + (FifoDepth + 4) * PassClocks;
  localparam int unsigned RestartsInMeasure = 1;

  localparam int unsigned ScaleClocks = ScaleFrac + 2;
  if (ScaleClocks >= 3 * PassClocks) begin : g_scale_margin
    $error("the energy scaling of %0d clocks outlasts the three vectoring passes", ScaleClocks);
  end
  if (MeasureClocks >= NumBinsOut) begin : g_symbol_margin
    $error("a measurement of %0d clocks outlasts a symbol of %0d bins", MeasureClocks, NumBinsOut);
  end
  if (MeasureClocks >= ClocksPerSymbol) begin : g_restart_margin
    $error(
        "a measurement of %0d clocks outlasts the restart spacing of %0d clocks",
        MeasureClocks,
        ClocksPerSymbol
    );
  end
  if ((2 ** EpochW) <= RestartsInMeasure) begin : g_epoch_margin
    $error("a %0d-bit epoch returns within %0d restarts", EpochW, RestartsInMeasure);
  end

  logic measuring;
  logic measure_window;
  logic measure_restarted_q;

  assign measuring = (state_q == StVectorUpper) || (state_q == StVectorLower) ||
                     (state_q == StVectorSum) || (state_q == StFinish) || (state_q == StFinish2) ||
                     (state_q == StFinish3);
  assign measure_window = done_pending_q || measuring;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      measure_restarted_q <= 1'b0;
    end else if (done_live || !measure_window) begin
      measure_restarted_q <= 1'b0;
    end else if (restart_i[done_info_q.carrier]) begin
      measure_restarted_q <= 1'b1;
    end
  end

  `IW_ASSERT(done_after_measurement_a, !(done_live && measuring && (state_q != StFinish3)))
  `IW_ASSERT(one_restart_in_measurement_a,
             !(measure_window && measure_restarted_q && restart_i[done_info_q.carrier]))
  `IW_PROVE(done_after_measurement_p, !(done_live && measuring && (state_q != StFinish3)))
  `IW_PROVE(one_restart_in_measurement_p,
            !(measure_window && measure_restarted_q && restart_i[done_info_q.carrier]))

  `IW_ASSERT(cordic_start_idle_a, !cordic_start || !cordic_busy)
  logic scale_pending;
  assign scale_pending = scale_busy || scale_total_next_q;

  `IW_ASSERT(scale_before_sum_a, !((state_q == StVectorSum) && cordic_done && scale_pending))
  `IW_ASSERT(noise_not_negative_a,
             !noise_update || noise_fresh_q[done_info_q.carrier] || !noise_next[NoiseW+2])
  `IW_ASSERT(rotation_fifo_no_overflow_a,
             !(fifo_push && !fifo_pop && (fifo_count_q == 3'(FifoDepth))))
  `IW_ASSERT(measured_before_next_start_a, !(start_live && done_pending_q))
  `IW_ASSERT(multiplier_free_a, !(cpr_valid_q && cur_live_q && mul_busy))
  `IW_ASSERT(done_not_lost_a, !(done_live && done_pending_q && (state_q != StFinish3)))
  `IW_ASSERT(ref_sum_not_lost_a, !(ref_sum_i.valid && ref_pending_q.valid && (state_q != StRefOut)))
  `IW_ASSERT(rsearch_not_lost_a, !(rsearch_i.valid && rsearch_q.valid && !rsearch_take))
  `IW_ASSERT(capture_not_own_copy_a,
             !(capture_i.valid && copy_active_q && (cur_q.carrier == copy_carrier_q)))
  `IW_ASSERT(store_capture_or_pilot_a, !(capture_i.valid && cp_write))
  `IW_ASSERT(store_copy_hold_single_a, !(copy_hold_q && copy_read_q))
  `IW_ASSERT_KNOWN(meas_valid_known_a, meas_o.valid)

endmodule
