// Link status of the previous crossing, sent on the header beat

interface l1c_link_status_if;
  import l1c_pkg::*;

  logic valid;
  serial_t serial;
  crossing_t crossing;
  lane_status_t [InputLanes-1:0] lane;
  logic aligned;
  logic realign_needed;
  logic bank;
  logic bank_flip;
  // Strobe of a completed alignment, ahead of the status of its first crossing
  logic align_done;

  modport source(
      output valid,
      output serial,
      output crossing,
      output lane,
      output aligned,
      output realign_needed,
      output bank,
      output bank_flip,
      output align_done
  );
  modport framer(
      input valid,
      input serial,
      input crossing,
      input lane,
      input aligned,
      input realign_needed,
      input bank
  );
  modport ctrl(
      input aligned,
      input realign_needed,
      input bank,
      input bank_flip,
      input align_done
  );
endinterface
