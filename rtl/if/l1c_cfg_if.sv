// Configuration bus from the control unit

interface l1c_cfg_if;
  import l1c_pkg::*;

  // Register access, one cycle wide; each unit returns read data on its own port one cycle later
  logic                         valid;
  logic                         write;
  logic      [CfgAddrWidth-1:0] addr;
  logic      [CfgDataWidth-1:0] wdata;
  logic                         bank;

  // Block-wide settings
  quadrant_t                    quadrant;
  logic                         eta_side;
  crossing_t                    orbit_length;
  logic                         realign;
  logic                         switch_request;

  modport ctrl(
      output valid,
      output write,
      output addr,
      output wdata,
      output bank,
      output quadrant,
      output eta_side,
      output orbit_length,
      output realign,
      output switch_request
  );
  modport unit(
      input valid,
      input write,
      input addr,
      input wdata,
      input bank,
      input quadrant,
      input eta_side,
      input orbit_length,
      input realign,
      input switch_request
  );
endinterface
