package iw_ddc_pkg;

  import iw_pkg::*;
  import iw_ddc_coef_pkg::*;

  // word lengths
  localparam int unsigned GuardBits = 4;
  localparam int unsigned MixW = FeW + GuardBits + 2;
  localparam int unsigned Hb1W = 20;
  localparam int unsigned Hb1FracBits = 2;

  // taps
  localparam int unsigned Hb1Taps = 4 * Hb1Half - 1;
  localparam int unsigned Hb2Taps = 4 * Hb2Half - 1;

  // pipeline depths, data_i to mixer output, mixer output to hb1 output, hb1 output to sample_o
  localparam int unsigned MixerDepth = CordicStages + 3;
  localparam int unsigned Hb1Depth = 7;
  localparam int unsigned Hb2Depth = 7;
  localparam int unsigned Latency = MixerDepth + Hb1Depth + Hb2Depth;

  // an output depends on the inputs of cycles t - SettleClocks .. t - Latency
  localparam int unsigned SettleClocks = Latency + 2 * (Hb2Taps - 1) + Hb1Taps - 1;
  localparam int unsigned RunCountW = $clog2(SettleClocks + 1);

  // positions of the +1 and -1 digits in the non-adjacent form of a positive constant
  function automatic logic [31:0] signed_digits(int value, bit negative);
    logic [31:0] mask = '0;
    int rest = value;
    for (int k = 0; k < 32; k++) begin
      if (rest % 2 != 0) begin
        if (rest % 4 == 1) begin
          mask[k] = !negative;
          rest = rest - 1;
        end else begin
          mask[k] = negative;
          rest = rest + 1;
        end
      end
      rest = rest / 2;
    end
    return mask;
  endfunction

  typedef struct packed {
    logic signed [MixW-1:0] re;
    logic signed [MixW-1:0] im;
  } mix_cplx_t;

  typedef struct packed {
    logic signed [Hb1W-1:0] re;
    logic signed [Hb1W-1:0] im;
  } hb1_cplx_t;

endpackage
