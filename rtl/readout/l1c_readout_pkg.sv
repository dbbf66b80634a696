// Readout definitions

package l1c_readout_pkg;
  import l1c_pkg::*;

  // Memory geometry
  localparam int unsigned RingAddrWidth = $clog2(RingDepth);
  localparam int unsigned DerandDepth = DerandEvents * DerandRowsPerEvent;
  localparam int unsigned DerandAddrWidth = $clog2(DerandDepth);
  localparam int unsigned SlotWidth = $clog2(DerandEvents);
  localparam int unsigned SlotPointerWidth = SlotWidth + 1;
  localparam int unsigned RecordIndexWidth = $clog2(DerandRowsPerEvent);
  localparam int unsigned BeatIndexWidth = $clog2(BeatsPerRecord);
  localparam int unsigned QueueIndexWidth = $clog2(DescriptorDepth);
  localparam int unsigned QueueCountWidth = QueueIndexWidth + 1;
  localparam int unsigned WrittenCountWidth = RingAddrWidth + 1;

  // Ring banks, one per row of 256-word macros, each with its own read register
  localparam int unsigned MacroRingDepth = 256;
  localparam int unsigned RingBankDepth = (RingDepth < MacroRingDepth) ? RingDepth : MacroRingDepth;
  localparam int unsigned RingBanks = RingDepth / RingBankDepth;
  localparam int unsigned RingBankAddrWidth = $clog2(RingBankDepth);
  localparam int unsigned RingBankWidth = (RingBanks > 1) ? $clog2(RingBanks) : 1;

  // Register fields
  localparam int unsigned LatencyWidth = 9;
  localparam int unsigned LevelWidth = 6;
  localparam int unsigned LevelLowLsb = 8;
  localparam int unsigned CounterWidth = 16;
  localparam int unsigned PendingWidth = 7;
  localparam logic [LatencyWidth-1:0] LatencyReset = 9'd128;
  localparam logic [WindowFieldWidth-1:0] LengthReset = 3'd5;
  localparam logic [WindowFieldWidth-1:0] PreReset = 3'd2;
  localparam logic [LevelWidth-1:0] HighReset = LevelWidth'(DescriptorDepth);
  localparam logic [LevelWidth-1:0] LowReset = LevelWidth'(DescriptorDepth * 3 / 4);

  // Window rules
  localparam int unsigned AheadLimit = 16;
  localparam int unsigned LifetimeLimit = 384;
  localparam int unsigned ReduceSteps = 6;

  // Crossing record layout
  localparam int unsigned QualityWord = 20;
  localparam int unsigned IntegrityWord = 21;
  localparam int unsigned IntegritySerialLsb = 16;

  // The ring keeps the words up to the integrity word, then the bare counts
  localparam int unsigned StoredCountsLsb = (IntegrityWord + 1) * LaneWordWidth;
  localparam int unsigned StoredWidth = StoredCountsLsb + $bits(timing_counts_t);

  // Mark the CRC error bit of every lane, tower and timing lanes alike
  function automatic logic [LaneWordWidth-1:0] crc_error_mask();
    logic [LaneWordWidth-1:0] mask;
    mask = '0;
    for (int lane = 0; lane < TowerLanes; lane++) mask[2*lane+1] = 1'b1;
    for (int lane = 0; lane < TimingLanes; lane++) mask[QualityTimingLsb+2*lane+1] = 1'b1;
    return mask;
  endfunction

  localparam logic [LaneWordWidth-1:0] CrcErrorMask = crc_error_mask();

  // Event header beat
  localparam int unsigned HeaderCrossingLsb = 32;
  localparam int unsigned HeaderFirstLsb = 44;
  localparam int unsigned HeaderLengthLsb = 56;
  localparam int unsigned HeaderNoDataBit = 59;
  localparam int unsigned HeaderCrcBit = 60;
  localparam int unsigned HeaderOrbitLsb = 64;
  localparam int unsigned HeaderQuadrantLsb = 96;
  localparam int unsigned HeaderEtaSideBit = 98;

  typedef logic [EventNumberWidth-1:0] event_number_t;
  typedef logic [WindowFieldWidth-1:0] window_field_t;
  typedef logic [RecordWidth-1:0] record_t;
  typedef logic [AxisWidth-1:0] beat_data_t;

  // Event fields known at the accept. An accept that comes before the first ring record has no
  // serial to count from, so it is marked and sent without data.
  typedef struct packed {
    event_number_t              event_number;
    crossing_t                  accept_crossing;
    logic [OrbitCountWidth-1:0] orbit_count;
    crossing_t                  first_crossing;
    window_field_t              length;
    crossing_t                  orbit;
    quadrant_t                  quadrant;
    logic                       eta_side;
    logic                       no_record;
  } event_info_t;

  // Descriptor queue entry
  typedef struct packed {
    event_info_t info;
    serial_t     first_serial;
  } descriptor_t;

  // Derandomizer slot header
  typedef struct packed {
    event_info_t info;
    logic        no_data;
    logic        crc_error;
  } slot_header_t;

  function automatic beat_data_t header_beat(slot_header_t slot);
    beat_data_t beat;
    beat = '0;
    beat[EventNumberWidth-1:0] = slot.info.event_number;
    beat[HeaderCrossingLsb+:CrossingWidth] = slot.info.accept_crossing;
    beat[HeaderFirstLsb+:CrossingWidth] = slot.info.first_crossing;
    beat[HeaderLengthLsb+:WindowFieldWidth] = slot.info.length;
    beat[HeaderNoDataBit] = slot.no_data;
    beat[HeaderCrcBit] = slot.crc_error;
    beat[HeaderOrbitLsb+:OrbitCountWidth] = slot.info.orbit_count;
    beat[HeaderQuadrantLsb+:QuadrantWidth] = slot.info.quadrant;
    beat[HeaderEtaSideBit] = slot.info.eta_side;
    return beat;
  endfunction

endpackage
