package iw_sync_pkg;

  import iw_pkg::*;

  // correlator
  localparam int unsigned HalfLen = FftN / 2;
  localparam int unsigned DelayAddrW = FftLog2;
  localparam int unsigned CountW = FftLog2 + 1;
  localparam int unsigned CorrSampleW = 12;
  localparam int unsigned CorrW = 35;
  localparam int unsigned EnergyW = 34;
  localparam int unsigned NormW = 17;
  localparam int unsigned RunAccW = 24;
  localparam int unsigned RunW = 11;
  localparam int unsigned RunGap = 64;
  localparam int unsigned RunMinLast = 63;
  localparam int unsigned RunMax = 1535;
  localparam int unsigned SmoothW = 32;
  localparam int unsigned SmoothShift = 6;
  localparam int unsigned PeakLag = 72;
  localparam int unsigned PeakAgeMax = 727;

  // framer
  localparam int unsigned PosW = 12;
  localparam int unsigned WinStart = 112;
  localparam int unsigned WinEnd = 1135;
  localparam int unsigned PeriodEnd = SymLen - 1;
  localparam int unsigned DetectPos = 87;
  localparam int unsigned CheckCenter = 63;
  localparam int unsigned CheckTol = 96;

  // derotator and loops
  localparam int unsigned AngleW = 20;
  localparam int unsigned CordicW = 21;
  localparam int unsigned CordicFracW = 3;
  localparam int unsigned LoopW = 32;
  localparam int unsigned LoopFracW = 24;
  localparam int unsigned ThetaW = 16;

  // integer offset search
  localparam int unsigned SearchProdW = 29;
  localparam int unsigned SegmentW = 31;
  localparam int unsigned SegmentShift = 12;
  localparam int unsigned SquareInW = 18;
  localparam int unsigned ScoreW = 44;
  localparam int unsigned NumCandidates = 5;

  typedef logic signed [RunAccW-1:0] run_acc_t;
  typedef logic signed [LoopW-1:0] loop_t;

  // one carrier sample leaving the correlator
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    epoch_t epoch;
    logic detect;
    logic [RunW-1:0] age;
    run_acc_t acc_re;
    run_acc_t acc_im;
    cplx_t data;
  } corr_row_t;

  // one framed sample on its way through the derotator
  typedef struct packed {
    logic valid;
    tag_t tag;
    logic [AngleW-1:0] angle;
    cplx_t data;
  } derot_row_t;

  // window move at a period start, in samples, positive later
  localparam int unsigned StepW = 8;
  localparam int unsigned StepCoarse = 12;
  localparam int unsigned StepMax = 96;
  typedef logic signed [StepW-1:0] step_t;

  // start of a symbol period, framer to loops
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    step_t step;
  } period_evt_t;

endpackage
