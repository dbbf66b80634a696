// Control unit definitions

package l1c_ctrl_pkg;
  import l1c_pkg::*;

  // Fast-command code word
  localparam int unsigned FcBitP1 = 0;
  localparam int unsigned FcBitP2 = 1;
  localparam int unsigned FcBitBc0 = 2;
  localparam int unsigned FcBitP4 = 3;
  localparam int unsigned FcBitL1a = 4;
  localparam int unsigned FcBitResync = 5;
  localparam int unsigned FcBitCounterReset = 6;
  localparam int unsigned FcBitP0 = 7;
  localparam int unsigned FcSyndromeWidth = 3;
  localparam int unsigned FcCodeBits = 7;

  // Strobe phase and relearn
  localparam int unsigned PhaseWidth = BeatWidth;
  localparam int unsigned RelearnWidth = 4;
  localparam int unsigned GapWidth = 4;

  // APB access
  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned ApbDataWidth = 32;

  // Register fields
  localparam int unsigned ControlReadoutEnable = 0;
  localparam int unsigned ControlResync = 1;
  localparam int unsigned ControlCounterReset = 2;
  localparam int unsigned StatusAligned = 0;
  localparam int unsigned StatusRealignNeeded = 1;
  localparam int unsigned StatusFcPhaseError = 2;
  localparam int unsigned StatusBusy = 3;
  localparam int unsigned StatusBc0Seen = 4;
  localparam int unsigned StatusSwitchPending = 5;
  localparam int unsigned StatusActiveBank = 6;
  localparam int unsigned StatusResyncActive = 7;
  localparam int unsigned RegionQuadrantLsb = 0;
  localparam int unsigned RegionEtaSide = RegionQuadrantLsb + QuadrantWidth;
  localparam int unsigned RegionWidth = RegionEtaSide + 1;
  localparam int unsigned BankSwitchRequest = 0;
  localparam int unsigned BankSwitchActive = 1;
  localparam int unsigned OrbitLengthMin = 16;
  localparam int unsigned BusyHighLsb = 0;
  localparam int unsigned BusyLowLsb = 8;
  localparam int unsigned BusyFieldWidth = 6;
  localparam int unsigned BusyHighMax = DescriptorDepth;
  localparam logic [RelearnWidth-1:0] FcRelearnDefault = 4'd8;

  // Address ranges outside the fixed registers
  localparam int unsigned LaneCounterBytes = 16;
  localparam logic [15:0] RegLaneCountersEnd = RegLaneCounters + 16'(LaneCounterBytes * InputLanes);
  localparam logic [15:0] RegBankedScalarEnd = RegRejectCeiling + 16'h0004;
  localparam logic [15:0] RegJetScaleEnd = 16'h1170;
  localparam logic [15:0] RegMirrorBase = RegBankedBase + RegMirrorOffset;
  localparam logic [15:0] RegMirrorEnd = RegBankedEnd + RegMirrorOffset;

  // Read position of the spy buffer, checked on writes
  localparam int unsigned SpyLaneLsb = 1;
  localparam int unsigned SpyLaneWidth = $clog2(InputLanes);
  localparam int unsigned SpyBeatLsb = SpyLaneLsb + SpyLaneWidth;
  localparam int unsigned SpyBeatWidth = 4;

  // Rate counters
  localparam int unsigned RateIntervalWidth = 16;
  localparam int unsigned RateCountWidth = 32;
  localparam int unsigned RateStatusWidth = 16;
  localparam logic [RateIntervalWidth-1:0] RateIntervalReset = 16'd1;
  localparam int unsigned RateJet = 0;
  localparam int unsigned RateEgamma = 1;
  localparam int unsigned RateTau = 2;
  localparam int unsigned RateL1a = 3;
  localparam int unsigned RateEvents = 4;
  localparam int unsigned RateDropped = 5;
  localparam int unsigned RateBusy = 6;
  localparam int unsigned RateRejectEcal = 7;
  localparam int unsigned RateRejectHcal = 8;
  localparam int unsigned RateResults = 9;
  localparam int unsigned RateClasses = 3;
  localparam int unsigned RecordJetWord = 0;
  localparam int unsigned RecordEgammaWord = 6;
  localparam int unsigned RecordTauWord = 12;

  // Global counters held by the control unit
  localparam int unsigned ErrorCounterWidth = 16;
  typedef enum logic [2:0] {
    CountRefused  = 3'd0,
    CountFcSingle = 3'd1,
    CountFcDouble = 3'd2,
    CountFcPhase  = 3'd3,
    CountBc0      = 3'd4,
    CountL1a      = 3'd5
  } ctrl_counter_e;
  localparam int unsigned CtrlCounters = 6;

  // Edges from the strobe at the ports to its count in a control counter
  localparam int unsigned CountLatency = 2;

  // Registers held by the control unit
  typedef enum logic [4:0] {
    LocalNone           = 5'd0,
    LocalId             = 5'd1,
    LocalVersion        = 5'd2,
    LocalControl        = 5'd3,
    LocalStatus         = 5'd4,
    LocalRegion         = 5'd5,
    LocalOrbitLength    = 5'd6,
    LocalBankSwitch     = 5'd7,
    LocalFcConfig       = 5'd8,
    LocalOrbitCount     = 5'd9,
    LocalCrossing       = 5'd10,
    LocalCounter        = 5'd11,
    LocalRateInterval   = 5'd12,
    LocalRateJetThr     = 5'd13,
    LocalRateEgThr      = 5'd14,
    LocalRateTauThr     = 5'd15,
    LocalRateStatus     = 5'd16,
    LocalRateJet        = 5'd17,
    LocalRateEgamma     = 5'd18,
    LocalRateTau        = 5'd19,
    LocalRateL1a        = 5'd20,
    LocalRateEvents     = 5'd21,
    LocalRateDropped    = 5'd22,
    LocalRateBusy       = 5'd23,
    LocalEventCount     = 5'd24,
    LocalRateRejectEcal = 5'd25,
    LocalRateRejectHcal = 5'd26
  } local_reg_e;

  // Address decode of one APB access
  typedef struct packed {
    logic                    mapped;
    logic                    local_reg;
    local_reg_e              select;
    ctrl_counter_e           counter_index;
    logic                    read_only;
    logic                    banked;
    logic                    mirror;
    logic                    run_locked;
    logic                    window;
    logic                    busy_levels;
    logic                    orbit_length;
    logic                    counter;
    logic                    spy_data;
    logic                    spy_addr;
    logic [CfgAddrWidth-1:0] bus_addr;
  } reg_decode_t;

  // APB slave sequence
  typedef enum logic [1:0] {
    ApbIdle    = 2'd0,
    ApbAccess1 = 2'd1,
    ApbAccess2 = 2'd2,
    ApbAccess3 = 2'd3
  } apb_state_e;

  // Decoded fast command
  typedef struct packed {
    logic counter_reset;
    logic resync;
    logic l1a;
    logic bc0;
  } fc_cmd_t;

  // Outcome of one strobe
  typedef struct packed {
    logic    strobe;
    fc_cmd_t cmd;
    logic    single_error;
    logic    double_error;
    logic    phase_ignored;
    logic    relearn;
    logic    phase_error;
  } fc_event_t;

endpackage
