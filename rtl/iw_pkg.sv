package iw_pkg;

  // carriers and clock
  localparam int unsigned NumCarriers = 4;
  localparam int unsigned CarrierW = 2;
  localparam int unsigned ClkHz = 76_800_000;

  // adc
  localparam int unsigned AdcLanes = 4;
  localparam int unsigned AdcW = 12;

  // datapath widths
  localparam int unsigned FeW = 16;
  localparam int unsigned SampleW = 16;
  localparam int unsigned BinW = 16;
  localparam int unsigned ChanW = 16;
  localparam int unsigned NoiseW = 32;
  localparam int unsigned PhaseW = 16;
  localparam int unsigned FreqWordW = 32;
  localparam int unsigned EqW = 12;
  localparam int unsigned RelW = 8;

  // waveform
  localparam int unsigned FftN = 1024;
  localparam int unsigned FftLog2 = 10;
  localparam int unsigned CpLen = 128;
  localparam int unsigned SymLen = FftN + CpLen;
  localparam int unsigned NumActive = 768;
  localparam int unsigned DcIndex = 384;
  localparam int unsigned GuardBins = 4;
  localparam int unsigned NumBinsOut = NumActive + 1 + 2 * GuardBins;
  localparam int unsigned ClocksPerSymbol = 4 * SymLen;
  localparam int unsigned ZcRoot = 77;
  localparam int unsigned ZcLength = 769;
  localparam int unsigned NumContPilots = 16;
  localparam int unsigned NumGridPilots = 256;
  localparam int unsigned MinDataSymbols = 4;
  localparam int unsigned MaxDataSymbols = 252;

  // tag fields
  localparam int unsigned EpochW = 4;
  localparam int unsigned FrameW = 8;
  localparam int unsigned DataIdxW = 8;
  localparam int unsigned WinOffW = 16;
  localparam int unsigned WinOffFracW = 8;
  localparam int unsigned BinShiftW = 5;
  localparam int unsigned VW = 10;
  localparam int unsigned VExtW = 11;

  // registers
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // counters read by the registers
  localparam int unsigned QueueLevelW = 8;

  typedef logic [CarrierW-1:0] carrier_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic signed [BinShiftW-1:0] bin_shift_t;
  typedef logic signed [PhaseW-1:0] phase_t;

  typedef enum logic [1:0] {
    SymS = 2'd0,
    SymR = 2'd1,
    SymD = 2'd2
  } sym_kind_e;

  typedef enum logic [1:0] {
    FiltLp = 2'd0,
    FiltBp = 2'd1,
    FiltHp = 2'd2
  } filt_sel_e;

  typedef enum logic [1:0] {
    SyncOff = 2'd0,
    SyncSearch = 2'd1,
    SyncAcquire = 2'd2,
    SyncTrack = 2'd3
  } sync_state_e;

  typedef struct packed {
    logic signed [SampleW-1:0] re;
    logic signed [SampleW-1:0] im;
  } cplx_t;

  // tag carried from the framer to the output
  typedef struct packed {
    carrier_t carrier;
    epoch_t epoch;
    sym_kind_e kind;
    logic [FrameW-1:0] frame;
    logic [DataIdxW-1:0] data_index;
    logic signed [WinOffW-1:0] win_offset;
    bin_shift_t bin_shift;
    logic uncorrected;
    logic first;
    logic last;
  } tag_t;

  // stage-2 output plan for one carrier
  typedef struct packed {
    logic ok;
    logic error;
    filt_sel_e stage1;
    filt_sel_e stage2;
    logic invert;
    logic [FreqWordW-1:0] nco_word;
  } fe_plan_t;

  // four-slot multiplexed stream, carrier c in slot c
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    cplx_t data;
  } mux_sample_t;

  // framed time-domain stream, useful part only
  typedef struct packed {
    logic  valid;
    tag_t  tag;
    cplx_t data;
  } sym_sample_t;

  // reordered bins, v = -4 .. 772
  typedef struct packed {
    logic valid;
    tag_t tag;
    logic signed [VExtW-1:0] v;
    cplx_t data;
  } bin_t;

  // resource element with its channel estimate, chest to eq
  typedef struct packed {
    logic valid;
    tag_t tag;
    logic [VW-1:0] v;
    logic pilot;
    logic stale;
    cplx_t y;
    cplx_t h;
    logic [NoiseW-1:0] noise_var;
  } re_t;

  // per-symbol measurements, chest to sync
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    epoch_t epoch;
    logic from_ref;
    phase_t phase_inc;
    logic signed [WinOffW-1:0] delay;
  } track_meas_t;

  // integer offset search result, sync to chest
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    epoch_t epoch;
    logic [FrameW-1:0] frame;
    logic pass;
    bin_shift_t shift;
  } rsearch_t;

  // applied configuration of one carrier
  typedef struct packed {
    logic enable;
    logic [FreqWordW-1:0] center_freq;
    logic [DataIdxW-1:0] n_data;
    logic [15:0] det_threshold;
    logic [3:0] fail_limit;
    logic [3:0] freq_kp_shift;
    logic [3:0] freq_ki_shift;
    logic [3:0] time_kp_shift;
    logic [3:0] time_ki_shift;
    logic [1:0] interp_set;
  } carrier_cfg_t;

  // status of one carrier from iw_sync
  typedef struct packed {
    sync_state_e state;
    logic signed [PhaseW-1:0] frac_offset;
    bin_shift_t int_offset;
    logic signed [31:0] freq_loop;
    logic signed [15:0] time_loop;
  } sync_status_t;

  // per-carrier event pulses, one clock each
  typedef struct packed {
    logic frame_detected;
    logic rsearch_fail;
    logic lock_loss;
    logic slip;
    logic data_start;
    logic restart_req;
    logic fft_drop;
    logic fft_drop_data;
    logic out_admit;
    logic out_drop;
    logic delivered;
  } carrier_evt_t;

  // axi4-stream sideband
  typedef struct packed {
    logic gap;
    logic pilot;
    logic [VW-1:0] v;
    logic [DataIdxW-1:0] data_index;
    logic [FrameW-1:0] frame;
    carrier_t carrier;
  } axis_user_t;

  typedef struct packed {
    logic [RelW-1:0] reliability;
    logic signed [EqW-1:0] q;
    logic signed [EqW-1:0] i;
  } axis_data_t;

  localparam int unsigned AxisDataW = $bits(axis_data_t);
  localparam int unsigned AxisUserW = $bits(axis_user_t);

endpackage
