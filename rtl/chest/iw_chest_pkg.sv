package iw_chest_pkg;

  import iw_pkg::*;

  localparam int unsigned NumSlots = 5;
  localparam int unsigned SlotW = 3;
  localparam int unsigned SlotWords = 389;
  localparam int unsigned SymWordW = 2 * $bits(cplx_t);
  localparam int unsigned SymAddrW = 13;
  localparam int unsigned SymWordAddrW = 9;
  localparam int unsigned TableAddrW = 12;
  localparam int unsigned GridW = 8;
  localparam int unsigned BlockW = 6;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrW = 3;
  localparam int unsigned MetaDepth = 9;
  localparam int unsigned MetaRef = 8;
  localparam int unsigned CordicW = 34;
  localparam int unsigned EnergyW = 38;
  localparam int unsigned RefSumW = 42;
  localparam int unsigned SegW = 2;

  // copies of the job setup lookup carrier
  localparam int unsigned LookMetaPhase0 = 0;
  localparam int unsigned LookMetaWin0 = 1;
  localparam int unsigned LookMetaPhase1 = 2;
  localparam int unsigned LookStamp0 = 3;
  localparam int unsigned LookStamp1 = 4;
  localparam int unsigned LookSlot = 5;
  localparam int unsigned LookMetaWin1 = 6;
  localparam int unsigned LookCopies = 7;

  // slot base addresses inside a carrier's 2,048 words
  function automatic logic [10:0] slot_base(logic [SlotW-1:0] slot);
    return 11'(32'(slot) * SlotWords);
  endfunction

  // one symbol as seen by the write side
  typedef struct packed {
    carrier_t carrier;
    epoch_t epoch;
    sym_kind_e kind;
    logic [FrameW-1:0] frame;
    logic [DataIdxW-1:0] data_index;
    logic signed [WinOffW-1:0] win_offset;
    bin_shift_t bin_shift;
    logic uncorrected;
    logic [SlotW-1:0] slot;
  } sym_info_t;

  typedef struct packed {
    logic valid;
    sym_info_t info;
  } sym_evt_t;

  // tracked offset of a window placed from r, per frame parity
  typedef struct packed {
    logic valid;
    logic [FrameW-1:0] frame;
    logic signed [WinOffW-1:0] offset;
  } place_t;

  // window correction in whole samples
  localparam int unsigned CorrectionW = 8;

  // symbol written and measured, with its gap count in the frame and the carrier's placements
  typedef struct packed {
    logic valid;
    sym_info_t info;
    phase_t phase;
    logic [SegW-1:0] seg;
    place_t [1:0] place;
  } sym_done_t;

  // continual pilot bin
  typedef struct packed {
    logic valid;
    logic [3:0] index;
    cplx_t data;
  } cp_evt_t;

  // r continual pilots at the five candidate shifts, {shift set, pilot}
  typedef struct packed {
    logic valid;
    logic [6:0] addr;
    cplx_t data;
  } capture_t;

  // continual pilot store, {carrier, set, pilot}
  localparam int unsigned StoreAddrW = 9;

  // job queue entry
  typedef struct packed {
    logic ref_job;
    carrier_t carrier;
    epoch_t epoch;
    logic [FrameW-1:0] frame;
    logic [DataIdxW-1:0] data_index;
    logic [SlotW-1:0] slot;
    logic signed [WinOffW-1:0] win_offset;
    bin_shift_t bin_shift;
    logic uncorrected;
    logic signed [CorrectionW-1:0] correction;
  } job_t;

  // pilot group stamp
  typedef struct packed {
    logic valid;
    logic [FrameW-1:0] frame;
    logic [BlockW-1:0] block;
  } stamp_t;

  // phase and window offset of a stored symbol
  typedef struct packed {
    phase_t phase;
    logic signed [WinOffW-1:0] win_offset;
    logic [SegW-1:0] seg;
  } meta_t;

  // reference slope sum handed to the measurement
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    epoch_t epoch;
    logic [FrameW-1:0] frame;
    logic signed [WinOffW-1:0] win_offset;
    logic signed [CordicW-1:0] re;
    logic signed [CordicW-1:0] im;
  } ref_sum_t;

endpackage
