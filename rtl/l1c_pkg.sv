// Cassis-L1CT shared definitions

package l1c_pkg;

  // Clock and crossing
  localparam int unsigned BeatsPerCrossing = 10;
  localparam int unsigned BeatWidth = 4;
  localparam int unsigned CrossingWidth = 12;
  localparam int unsigned SerialWidth = 16;
  localparam int unsigned OrbitLengthDefault = 3564;
  localparam int unsigned OrbitCountWidth = 32;

  // Fast commands
  localparam int unsigned FcWordWidth = 8;

  // Build geometry
  //
  // The reduced geometry keeps the rows, beats and number formats and drops η columns, so every
  // unit runs the same pipeline on fewer lanes and sites. It exists for unit layouts only.
`ifdef L1C_GEOMETRY_REDUCED
  localparam int unsigned Columns = 8;
  localparam int unsigned SpyCrossings = 16;
  localparam int unsigned DerandEvents = 4;
  localparam int unsigned DescriptorDepth = 8;
`else
  localparam int unsigned Columns = 32;
  localparam int unsigned SpyCrossings = 64;
  localparam int unsigned DerandEvents = 16;
  localparam int unsigned DescriptorDepth = 32;
`endif

  // Tower grid
  localparam int unsigned Rows = 26;
  localparam int unsigned CoreRowFirst = 4;
  localparam int unsigned CoreRowLast = 21;
  localparam int unsigned CoreRows = 18;
  localparam int unsigned CoreColumnFirst = 4;
  localparam int unsigned CoreColumns = Columns - CoreColumnFirst;
  localparam int unsigned RowGroups = 9;
  localparam int unsigned RowsPerGroup = 3;
  localparam int unsigned TowersPerBeat = RowsPerGroup * Columns;
  localparam int unsigned GlobalPhiPositions = 72;
  localparam int unsigned QuadrantWidth = 2;

  // Core positions
  localparam int unsigned CorePositionWidth = $clog2((CoreRows > CoreColumns) ? CoreRows :
                                                      CoreColumns);

  // Lanes
  localparam int unsigned TowersPerWord = 4;
  localparam int unsigned LanesPerRow = Columns / TowersPerWord;
  localparam int unsigned TowerLanes = RowsPerGroup * LanesPerRow;
  localparam int unsigned TimingLanes = RowsPerGroup;
  localparam int unsigned InputLanes = TowerLanes + TimingLanes;
  localparam int unsigned OutputLanes = 3;
  localparam int unsigned LaneWordWidth = 64;
  localparam logic [7:0] FrameMarker = 8'hBC;
  localparam logic [31:0] CrcPolynomial = 32'h04C1_1DB7;

  // Timing lanes stay masked until software brings their links up
  localparam logic [InputLanes-1:0] LaneMaskReset = {{TimingLanes{1'b1}}, {TowerLanes{1'b0}}};

  // Header word fields
  localparam int unsigned HdrMarkerLsb = 0;
  localparam int unsigned HdrLaneLsb = 8;
  localparam int unsigned HdrCrossingLsb = 16;
  localparam int unsigned HdrCrcLsb = 32;

  // Number formats
  localparam int unsigned RawWidth = 8;
  localparam int unsigned CalWidth = 16;
  localparam int unsigned CalFraction = 7;
  localparam int unsigned TowerSumWidth = 17;
  localparam int unsigned SumWords = 4;
  localparam int unsigned SumWidth = 32;
  localparam int unsigned Sum3Width = 21;
  localparam int unsigned Sum5Width = 22;
  localparam int unsigned Sum9Width = 24;
  localparam int unsigned Ecal3Width = 20;
  localparam int unsigned Hcal3Width = 20;
  localparam int unsigned StripWidth = 18;
  localparam int unsigned RhoWidth = 17;
  localparam int unsigned RhoFraction = 9;
  localparam int unsigned RingSumWidth = 20;
  localparam int unsigned RingCountWidth = 5;
  localparam int unsigned RecipWidth = 23;
  localparam int unsigned RecipShift = 20;
  localparam int unsigned JetScaleWidth = 10;
  localparam int unsigned JetScaleFraction = 8;
  localparam int unsigned EtWidth = 12;
  localparam logic [EtWidth-1:0] EtMax = '1;

  // Objects
  localparam int unsigned ObjectsPerClass = 12;
  localparam int unsigned JetBlock = 5;
  localparam int unsigned JetBands = (CoreRows + JetBlock - 1) / JetBlock;
  localparam int unsigned JetBins = (CoreColumns + JetBlock - 1) / JetBlock;
  localparam int unsigned JetSlots = JetBands * JetBins;
  localparam int unsigned ClusterBinColumns = 2;
  localparam int unsigned ClusterSlotsPerBin = 2;
  localparam int unsigned ClusterSlots = ClusterSlotsPerBin * (CoreColumns / ClusterBinColumns);
  localparam int unsigned SitesPerBeat = RowsPerGroup * CoreColumns;
  localparam int unsigned ObjectWidth = 32;
  localparam int unsigned QualityWidth = 10;
  localparam int unsigned ObjectPositionWidth = (ObjectWidth - QualityWidth - EtWidth) / 2;
  localparam int unsigned QualitySaturated = 0;
  localparam int unsigned QualityShape = 1;
  localparam int unsigned QualityIsolated = 2;
  localparam int unsigned IsoRawWidth = Sum5Width;
  localparam int unsigned IsoThrWidth = 8;

  // Crossing record and readout
  localparam int unsigned RecordWords = 24;
  localparam int unsigned RecordWidth = RecordWords * LaneWordWidth;
  localparam int unsigned RingDepth = 512;
  localparam int unsigned DerandRowsPerEvent = 8;
  localparam int unsigned MaxWindow = 5;
  localparam int unsigned AxisWidth = 256;
  localparam int unsigned BeatsPerRecord = RecordWidth / AxisWidth;
  localparam int unsigned EventNumberWidth = 24;

  // Link quality word: two bits per tower lane, then these, then two per timing lane
  localparam int unsigned QualityAlignedBit = 2 * TowerLanes;
  localparam int unsigned QualityRealignBit = 2 * TowerLanes + 1;
  localparam int unsigned QualityBankBit = 2 * TowerLanes + 2;
  localparam int unsigned QualityTimingLsb = 2 * TowerLanes + 3;

  // Timing counts in the record's spare words, ECAL low and HCAL high
  localparam int unsigned RecordFlaggedWord = 22;
  localparam int unsigned RecordRejectedWord = 23;
  localparam int unsigned RecordHcalLsb = 32;
  localparam int unsigned TimingCountWidth = 9;

  // Readout window register fields
  localparam int unsigned WindowFieldWidth = 3;
  localparam int unsigned WindowLengthLsb = 0;
  localparam int unsigned WindowPreLsb = 4;

  // Spy buffer
  localparam int unsigned SpyRows = SpyCrossings * BeatsPerCrossing;

  // Fixed latency
  localparam int unsigned AlignMargin = 4;
  localparam int unsigned FixedLatency = 32;
  localparam int unsigned FramerSlot = FixedLatency + 5;
  localparam int unsigned BankDrainCycles = 64;

  // Configuration bus and the units that answer it
  localparam int unsigned CfgAddrWidth = 16;
  localparam int unsigned CfgDataWidth = 32;
  localparam int unsigned ApbStrbWidth = CfgDataWidth / 8;
  localparam int unsigned CfgUnits = 8;
  localparam int unsigned CfgLinkRx = 0;
  localparam int unsigned CfgTowerCal = 1;
  localparam int unsigned CfgPileup = 2;
  localparam int unsigned CfgJetFinder = 3;
  localparam int unsigned CfgCluster = 4;
  localparam int unsigned CfgSums = 5;
  localparam int unsigned CfgReadout = 6;
  localparam int unsigned CfgSpy = 7;

  typedef logic [CrossingWidth-1:0] crossing_t;
  typedef logic [SerialWidth-1:0] serial_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [QuadrantWidth-1:0] quadrant_t;

  // Crossing tag carried by every beat of the trigger path
  typedef struct packed {
    logic      valid;
    beat_t     beat;
    crossing_t crossing;
    serial_t   serial;
    logic      bank;
    logic      first;
    logic      aligned;
  } tag_t;

  // Raw tower as received: HCAL in the high byte
  typedef struct packed {
    logic [RawWidth-1:0] hcal;
    logic [RawWidth-1:0] ecal;
  } raw_tower_t;

  // Calibrated tower, 9.7 of the 0.5 GeV LSB
  typedef struct packed {
    logic [CalWidth-1:0] ecal;
    logic [CalWidth-1:0] hcal;
    logic                ecal_sat;
    logic                hcal_sat;
  } cal_tower_t;

  // Object word. Its layout is fixed by the output format, so a smaller grid leaves the top
  // position bits zero.
  typedef struct packed {
    logic [QualityWidth-1:0]        quality;
    logic [ObjectPositionWidth-1:0] phi;
    logic [ObjectPositionWidth-1:0] eta;
    logic [EtWidth-1:0]             et;
  } object_t;

  // Sort key: valid on top, then ET, then smaller phi and eta first
  typedef struct packed {
    logic                         valid;
    logic [EtWidth-1:0]           et;
    logic [CorePositionWidth-1:0] phi_inv;
    logic [CorePositionWidth-1:0] eta_inv;
  } sort_key_t;

  // Jet candidate in a fixed slot
  typedef struct packed {
    logic                         valid;
    logic [EtWidth-1:0]           et;
    logic [CorePositionWidth-1:0] phi;
    logic [CorePositionWidth-1:0] eta;
    logic                         sat;
  } jet_cand_t;

  // e/γ or τ candidate of one slot, before isolation
  typedef struct packed {
    logic                         valid;
    logic [EtWidth-1:0]           et;
    logic [CorePositionWidth-1:0] phi;
    logic [CorePositionWidth-1:0] eta;
    logic                         sat;
    logic                         shape;
    logic [IsoRawWidth-1:0]       iso_raw;
  } cluster_cand_t;

  // Out-of-time bits of one tower
  typedef struct packed {
    logic hcal;
    logic ecal;
  } tower_timing_t;

  // Out-of-time rejection settings of the active bank
  typedef struct packed {
    logic [Columns-1:0]  ecal_mask;
    logic [Columns-1:0]  hcal_mask;
    logic [RawWidth-1:0] ecal_ceiling;
    logic [RawWidth-1:0] hcal_ceiling;
  } reject_cfg_t;

  typedef logic [TimingCountWidth-1:0] timing_count_t;

  // Core deposits of one crossing that carried a timing bit or were rejected
  typedef struct packed {
    timing_count_t rejected_hcal;
    timing_count_t rejected_ecal;
    timing_count_t flagged_hcal;
    timing_count_t flagged_ecal;
  } timing_counts_t;

  // Link status of one lane for one crossing
  typedef struct packed {
    logic crc_error;
    logic missing;
  } lane_status_t;

  // Per-lane receiver state
  typedef enum logic [1:0] {
    LockHunt   = 2'd0,
    LockVerify = 2'd1,
    LockLocked = 2'd2
  } lock_state_e;

  function automatic sort_key_t object_key(object_t obj);
    sort_key_t key;
    key.valid   = obj.et != '0;
    key.et      = obj.et;
    key.phi_inv = ~CorePositionWidth'(obj.phi);
    key.eta_inv = ~CorePositionWidth'(obj.eta);
    return key;
  endfunction

  function automatic object_t jet_object(jet_cand_t cand);
    object_t obj;
    obj = '0;
    if (cand.valid) begin
      obj.et = cand.et;
      obj.eta = ObjectPositionWidth'(cand.eta);
      obj.phi = ObjectPositionWidth'(cand.phi);
      obj.quality[QualitySaturated] = cand.sat;
    end
    return obj;
  endfunction

  // Register map, byte addresses
  localparam logic [15:0] RegId           = 16'h0000;
  localparam logic [15:0] RegVersion      = 16'h0004;
  localparam logic [15:0] RegControl      = 16'h0008;
  localparam logic [15:0] RegStatus       = 16'h000C;
  localparam logic [15:0] RegRegion       = 16'h0010;
  localparam logic [15:0] RegOrbitLength  = 16'h0014;
  localparam logic [15:0] RegBankSwitch   = 16'h0018;
  localparam logic [15:0] RegLaneMask     = 16'h001C;
  localparam logic [15:0] RegLockConfig   = 16'h0020;
  localparam logic [15:0] RegFcConfig     = 16'h0024;
  localparam logic [15:0] RegL1aLatency   = 16'h0028;
  localparam logic [15:0] RegWindow       = 16'h002C;
  localparam logic [15:0] RegBusyLevels   = 16'h0030;
  localparam logic [15:0] RegOrbitCount   = 16'h0040;
  localparam logic [15:0] RegEventCount   = 16'h0044;
  localparam logic [15:0] RegCrossing     = 16'h0048;
  localparam logic [15:0] RegLaneLocked   = 16'h004C;
  localparam logic [15:0] RegLaneAligned  = 16'h0050;
  localparam logic [15:0] RegCntL1a       = 16'h0060;
  localparam logic [15:0] RegCntDropped   = 16'h0064;
  localparam logic [15:0] RegCntNoData    = 16'h0068;
  localparam logic [15:0] RegCntRefused   = 16'h006C;
  localparam logic [15:0] RegCntFcSingle  = 16'h0070;
  localparam logic [15:0] RegCntFcDouble  = 16'h0074;
  localparam logic [15:0] RegCntFcPhase   = 16'h0078;
  localparam logic [15:0] RegCntBc0       = 16'h007C;
  localparam logic [15:0] RegCntAlignment = 16'h0080;
  localparam logic [15:0] RegLaneCounters = 16'h0100;
  localparam logic [15:0] RegSpyControl   = 16'h0800;
  localparam logic [15:0] RegSpyStart     = 16'h0804;
  localparam logic [15:0] RegSpyStatus    = 16'h0808;
  localparam logic [15:0] RegSpyAddr      = 16'h080C;
  localparam logic [15:0] RegSpyData      = 16'h0810;
  localparam logic [15:0] RegRateInterval = 16'h0900;
  localparam logic [15:0] RegRateJetThr   = 16'h0904;
  localparam logic [15:0] RegRateEgThr    = 16'h0908;
  localparam logic [15:0] RegRateTauThr   = 16'h090C;
  localparam logic [15:0] RegRateStatus   = 16'h0910;
  localparam logic [15:0] RegRateJet      = 16'h0920;
  localparam logic [15:0] RegRateEgamma   = 16'h0924;
  localparam logic [15:0] RegRateTau      = 16'h0928;
  localparam logic [15:0] RegRateL1a      = 16'h092C;
  localparam logic [15:0] RegRateEvents   = 16'h0930;
  localparam logic [15:0] RegRateDropped  = 16'h0934;
  localparam logic [15:0] RegRateBusy     = 16'h0938;
  localparam logic [15:0] RegRateRejectEcal = 16'h093C;
  localparam logic [15:0] RegRateRejectHcal = 16'h0940;
  localparam logic [15:0] RegBankedBase   = 16'h1000;
  localparam logic [15:0] RegJetSeedThr   = 16'h1000;
  localparam logic [15:0] RegPileupThr    = 16'h1004;
  localparam logic [15:0] RegEgSeedThr    = 16'h1008;
  localparam logic [15:0] RegTauSeedThr   = 16'h100C;
  localparam logic [15:0] RegEgHoe        = 16'h1010;
  localparam logic [15:0] RegEgShape      = 16'h1014;
  localparam logic [15:0] RegEgIsoThr     = 16'h1018;
  localparam logic [15:0] RegTauIsoThr    = 16'h101C;
  localparam logic [15:0] RegSumThr       = 16'h1020;
  localparam logic [15:0] RegHtThr        = 16'h1024;
  localparam logic [15:0] RegEtMask       = 16'h1028;
  localparam logic [15:0] RegHtMask       = 16'h102C;
  localparam logic [15:0] RegRejectEcal   = 16'h1030;
  localparam logic [15:0] RegRejectHcal   = 16'h1034;
  localparam logic [15:0] RegRejectCeiling = 16'h1038;
  localparam logic [15:0] RegJetScale     = 16'h1100;
  localparam logic [15:0] RegCalEcal      = 16'h1200;
  localparam logic [15:0] RegCalHcal      = 16'h1400;
  localparam logic [15:0] RegBankedEnd    = 16'h1600;
  localparam logic [15:0] RegMirrorOffset = 16'h2000;

  localparam logic [31:0] IdValue = 32'h4C31_4354;
  localparam logic [31:0] VersionValue = 32'h0001_0100;

endpackage
