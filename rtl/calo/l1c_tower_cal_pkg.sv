// Tower calibration definitions

package l1c_tower_cal_pkg;
  import l1c_pkg::*;

  localparam int unsigned Banks = 2;
  localparam int unsigned Kinds = 2;
  localparam int unsigned KindEcal = 0;
  localparam int unsigned KindHcal = 1;
  localparam int unsigned Words = 4;
  localparam int unsigned Segments = 4;
  localparam int unsigned Breakpoints = Segments - 1;
  localparam int unsigned BreakpointWordWidth = Breakpoints * RawWidth;

  // Columns of one part
  localparam int unsigned PartColumns = 2;
  localparam int unsigned Parts = Columns / PartColumns;

  // Register address fields
  localparam int unsigned WordLsb = 2;
  localparam int unsigned WordBits = 2;
  localparam int unsigned ColumnLsb = WordLsb + WordBits;
  localparam int unsigned ColumnBits = 5;
  localparam int unsigned TableLsb = ColumnLsb + ColumnBits;
  localparam logic [CfgAddrWidth-TableLsb-1:0] EcalTable = RegCalEcal[CfgAddrWidth-1:TableLsb];
  localparam logic [CfgAddrWidth-TableLsb-1:0] HcalTable = RegCalHcal[CfgAddrWidth-1:TableLsb];

  // Calibration words
  localparam int unsigned WordSlopes = 0;
  localparam int unsigned WordOffsetsLow = 1;
  localparam int unsigned WordOffsetsHigh = 2;
  localparam int unsigned WordBreakpoints = 3;

  typedef logic [CfgDataWidth-1:0] word_t;
  typedef logic [ColumnBits-1:0] column_t;

  // Register address above the byte offset
  typedef struct packed {
    logic [CfgAddrWidth-TableLsb-1:0] table_select;
    column_t                          column;
    logic [WordBits-1:0]              word;
  } address_t;

  // One column's calibration words
  typedef struct packed {
    logic [BreakpointWordWidth-1:0] breakpoints;
    word_t                          offsets_high;
    word_t                          offsets_low;
    word_t                          slopes;
  } cal_table_t;

  // Out-of-time rejection registers
  localparam address_t RejectEcalAddress = RegRejectEcal[CfgAddrWidth-1:WordLsb];
  localparam address_t RejectHcalAddress = RegRejectHcal[CfgAddrWidth-1:WordLsb];
  localparam address_t RejectCeilingAddress = RegRejectCeiling[CfgAddrWidth-1:WordLsb];

  // Rejection settings of a column group in one bank
  typedef struct packed {
    logic [Kinds-1:0][PartColumns-1:0] mask;
    logic [Kinds-1:0][RawWidth-1:0]    ceiling;
  } reject_table_t;

  localparam reject_table_t RejectReset = '{mask: '0, ceiling: '1};

  // Timing counts of one beat
  localparam int unsigned BeatCountWidth = $clog2(TowersPerBeat + 1);

  typedef logic [BeatCountWidth-1:0] beat_count_t;

  typedef struct packed {
    beat_count_t rejected_hcal;
    beat_count_t rejected_ecal;
    beat_count_t flagged_hcal;
    beat_count_t flagged_ecal;
  } beat_counts_t;

  localparam cal_table_t CalIdentity = '{
      breakpoints: 24'hC0_8040,
      offsets_high: 32'h6000_4000,
      offsets_low: 32'h2000_0000,
      slopes: 32'h8080_8080
  };

endpackage
