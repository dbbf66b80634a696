// Link receiver definitions

package l1c_link_pkg;
  import l1c_pkg::*;

  // Elastic buffer and header table
  localparam int unsigned BufferDepth = 32;
  localparam int unsigned StampWidth = 6;
  localparam int unsigned HeaderEntries = 4;

  // A frame is on time when its header arrived at P_n - 27 to P_n. The lookup runs three edges
  // after the latest on-time header and sees it at age 1, so the oldest one has age 28.
  localparam int unsigned OnTimeSpan = 27;
  localparam int unsigned OnTimeAge = OnTimeSpan + 1;

  // Alignment
  localparam int unsigned QuietCycles = 16;
  localparam int unsigned WindowEdges = 16;
  localparam int unsigned StaleCrossings = 16;

  // Field widths
  localparam int unsigned CrcWidth = 32;
  localparam int unsigned MarkerWidth = 8;
  localparam int unsigned LockCountWidth = 4;
  localparam int unsigned TimeoutWidth = 16;
  localparam int unsigned LaneCounterWidth = 16;

  typedef logic [StampWidth-1:0] stamp_t;
  typedef logic [LockCountWidth-1:0] lock_count_t;
  typedef logic [TimeoutWidth-1:0] timeout_t;

  // LOCK_CONFIG register
  typedef struct packed {
    timeout_t    timeout;
    logic [3:0]  unused_high;
    lock_count_t loss;
    logic [3:0]  unused_low;
    lock_count_t verify;
  } lock_config_t;

  localparam lock_config_t LockConfigReset = 32'h0100_0304;

  // Lane counters, in address order
  typedef enum logic [1:0] {
    FieldCrc      = 2'd0,
    FieldHeader   = 2'd1,
    FieldLockLoss = 2'd2,
    FieldLate     = 2'd3
  } lane_field_e;

  localparam int unsigned LaneCounters = 4;
  localparam int unsigned LaneCounterStride = 16;

endpackage
