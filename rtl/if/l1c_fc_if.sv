// Decoded fast commands and readout state between control and readout

interface l1c_fc_if;
  import l1c_pkg::*;

  logic                             l1a;
  crossing_t                        l1a_crossing;
  logic      [EventNumberWidth-1:0] event_number;
  logic      [ OrbitCountWidth-1:0] orbit_count;
  logic                             resync;
  logic                             counter_reset;
  logic                             busy;
  logic                             drained;
  logic                             dropped;
  logic                             event_sent;

  modport ctrl(
      output l1a,
      output l1a_crossing,
      output event_number,
      output orbit_count,
      output resync,
      output counter_reset,
      input busy,
      input drained,
      input dropped,
      input event_sent
  );
  modport readout(
      input l1a,
      input l1a_crossing,
      input event_number,
      input orbit_count,
      output busy,
      output drained,
      output dropped,
      output event_sent
  );
endinterface
