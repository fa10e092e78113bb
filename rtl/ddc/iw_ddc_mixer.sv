module iw_ddc_mixer
  import iw_pkg::*;
  import iw_ddc_coef_pkg::*;
  import iw_ddc_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                valid_i,
    input  logic      [FeW-1:0] data_i,
    input  fe_plan_t            plan_i,
    input  logic                restart_i,
    output mix_cplx_t           mix_o
);

  `include "iw_assert.svh"

  typedef logic signed [MixW-1:0] mix_t;
  typedef logic signed [AngleW-1:0] angle_t;

  logic [FreqWordW-1:0] phase_q;
  logic run;
  logic signed [FeW-1:0] sample_q;
  logic [AngleW-1:0] angle_q;
  logic invert_q;

  logic [AngleW-1:0] rounded;
  logic [1:0] quadrant;
  mix_t scaled;

  mix_t x_q[CordicStages+1];
  mix_t y_q[CordicStages+1];
  angle_t z_q[CordicStages];
  logic invert_pipe_q[CordicStages+1];
  mix_cplx_t mix_q;

  // phase accumulator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (restart_i) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + plan_i.nco_word;
    end
  end

  // input register
  assign run = valid_i && plan_i.ok && !restart_i;

  always_ff @(posedge clk_i) begin
    sample_q <= run ? signed'(data_i) : '0;
    angle_q  <= phase_q[FreqWordW-1-:AngleW];
    invert_q <= plan_i.invert;
  end

  // quadrant, rounded to the nearest quarter turn
  assign rounded  = angle_q + AngleW'(1 << (AngleW - 3));
  assign quadrant = rounded[AngleW-1-:2];
  assign scaled   = mix_t'(sample_q) <<< GuardBits;

  always_ff @(posedge clk_i) begin
    unique case (quadrant)
      2'd0: begin
        x_q[0] <= scaled;
        y_q[0] <= '0;
      end
      2'd1: begin
        x_q[0] <= '0;
        y_q[0] <= -scaled;
      end
      2'd2: begin
        x_q[0] <= -scaled;
        y_q[0] <= '0;
      end
      default: begin
        x_q[0] <= '0;
        y_q[0] <= scaled;
      end
    endcase
    z_q[0] <= angle_t'(signed'({~rounded[AngleW-3], rounded[AngleW-4:0]}));
    invert_pipe_q[0] <= invert_q;
  end

  // cordic iterations, rotating by -z
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < CordicStages; i++) begin
      if (!z_q[i][AngleW-1]) begin
        x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        if (i + 1 < CordicStages) begin
          z_q[i+1] <= z_q[i] - angle_t'(Atan[i]);
        end
      end else begin
        x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        if (i + 1 < CordicStages) begin
          z_q[i+1] <= z_q[i] + angle_t'(Atan[i]);
        end
      end
      invert_pipe_q[i+1] <= invert_pipe_q[i];
    end
  end

  // conjugation
  always_ff @(posedge clk_i) begin
    mix_q.re <= x_q[CordicStages];
    mix_q.im <= invert_pipe_q[CordicStages] ? -y_q[CordicStages] : y_q[CordicStages];
  end

  assign mix_o = mix_q;

  `IW_ASSERT_KNOWN(PhaseKnown, phase_q)

endmodule
