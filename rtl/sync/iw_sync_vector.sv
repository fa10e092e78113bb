module iw_sync_vector
  import iw_pkg::*;
  import iw_sync_pkg::*;
  import iw_sync_tables_pkg::CordicAtan;
  import iw_sync_tables_pkg::CordicStages;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic        [NumCarriers-1:0] restart_i,
    input  logic                          req_valid_i,
    input  carrier_t                      req_carrier_i,
    input  run_acc_t                      req_re_i,
    input  run_acc_t                      req_im_i,
    output logic                          done_o,
    output carrier_t                      done_carrier_o,
    output logic signed [     ThetaW-1:0] theta_o
);

  `include "iw_assert.svh"

  localparam int unsigned VecW = RunAccW + 3;
  localparam int unsigned IterW = $clog2(CordicStages);

  typedef logic signed [VecW-1:0] vec_t;
  typedef enum logic [1:0] {
    VecIdle,
    VecRun,
    VecDone
  } vec_state_e;

  logic [NumCarriers-1:0] pending_q;
  run_acc_t pend_re_q[NumCarriers], pend_im_q[NumCarriers];
  vec_state_e state_q;
  carrier_t sel_q;
  logic [IterW-1:0] iter_q;
  logic add_q;
  vec_t x_q, y_q;
  vec_t shift_x_q, shift_y_q;
  logic signed [AngleW-1:0] z_q;
  logic signed [AngleW-1:0] atan_q;

  logic pick_valid;
  carrier_t pick;

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int c = NumCarriers - 1; c >= 0; c--) begin
      if (pending_q[c]) begin
        pick_valid = 1'b1;
        pick = carrier_t'(c);
      end
    end
  end

  vec_t start_x, start_y;
  assign start_x = VecW'(pend_re_q[pick]);
  assign start_y = VecW'(pend_im_q[pick]);

  // Each iteration takes two clocks, the variable shift in the first and the additions in the
  // second, because shifter and adder in one clock miss the period.
  always_ff @(posedge clk_i) begin
    shift_x_q <= x_q >>> iter_q;
    shift_y_q <= y_q >>> iter_q;
    atan_q    <= CordicAtan[iter_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      for (int c = 0; c < NumCarriers; c++) begin
        pend_re_q[c] <= '0;
        pend_im_q[c] <= '0;
      end
      state_q <= VecIdle;
      sel_q   <= '0;
      iter_q  <= '0;
      add_q   <= 1'b0;
      x_q     <= '0;
      y_q     <= '0;
      z_q     <= '0;
    end else begin
      unique case (state_q)
        VecIdle: begin
          if (pick_valid) begin
            pending_q[pick] <= 1'b0;
            sel_q <= pick;
            iter_q <= '0;
            add_q <= 1'b0;
            state_q <= VecRun;

            // left half plane turns by half a turn first
            if (start_x < 0) begin
              x_q <= -start_x;
              y_q <= -start_y;
              z_q <= AngleW'(2 ** (AngleW - 1));
            end else begin
              x_q <= start_x;
              y_q <= start_y;
              z_q <= '0;
            end
          end
        end
        VecRun: begin
          add_q <= !add_q;
          if (add_q) begin
            if (y_q >= 0) begin
              x_q <= x_q + shift_y_q;
              y_q <= y_q - shift_x_q;
              z_q <= z_q + atan_q;
            end else begin
              x_q <= x_q - shift_y_q;
              y_q <= y_q + shift_x_q;
              z_q <= z_q - atan_q;
            end
            iter_q <= iter_q + 1'b1;
            if (iter_q == IterW'(CordicStages - 1)) begin
              state_q <= VecDone;
            end
          end
        end
        VecDone: begin
          state_q <= VecIdle;
        end
        default: begin
          state_q <= VecIdle;
        end
      endcase

      // restarts drop work of the carrier
      for (int c = 0; c < NumCarriers; c++) begin
        if (restart_i[c]) begin
          pending_q[c] <= 1'b0;
        end
      end
      if (req_valid_i) begin
        pending_q[req_carrier_i] <= 1'b1;
        pend_re_q[req_carrier_i] <= req_re_i;
        pend_im_q[req_carrier_i] <= req_im_i;
      end
    end
  end

  logic signed [AngleW:0] rounded;
  assign rounded = (AngleW + 1)'(z_q) + (AngleW + 1)'(2 ** (AngleW - ThetaW - 1));
  assign done_o = (state_q == VecDone) && !restart_i[sel_q];
  assign done_carrier_o = sel_q;
  assign theta_o = ThetaW'(rounded >>> (AngleW - ThetaW));

  `IW_ASSERT(req_while_idle_a, !(req_valid_i && pending_q[req_carrier_i]))

endmodule
