// Window engine site bus, one entry per core site of the beat

interface l1c_site_if;
  import l1c_pkg::*;

  tag_t tag;
  logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t_centre;
  logic [SitesPerBeat-1:0][CalWidth-1:0]      e_centre;
  logic [SitesPerBeat-1:0][Sum3Width-1:0]     t_3x3;
  logic [SitesPerBeat-1:0][Sum5Width-1:0]     t_5x5;
  logic [SitesPerBeat-1:0][Sum9Width-1:0]     t_9x9;
  logic [SitesPerBeat-1:0][Ecal3Width-1:0]    e_3x3;
  logic [SitesPerBeat-1:0][Hcal3Width-1:0]    h_3x3;
  logic [SitesPerBeat-1:0][StripWidth-1:0]    e_strip;
  logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t9_max_strict;
  logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t9_max_loose;
  logic [SitesPerBeat-1:0][CalWidth-1:0]      e3_max_strict;
  logic [SitesPerBeat-1:0][CalWidth-1:0]      e3_max_loose;
  logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t3_max_strict;
  logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t3_max_loose;
  logic [SitesPerBeat-1:0]                    t9_sat;
  logic [SitesPerBeat-1:0]                    t3_sat;
  logic [SitesPerBeat-1:0]                    e3_sat;

  modport source(
      output tag,
      output t_centre,
      output e_centre,
      output t_3x3,
      output t_5x5,
      output t_9x9,
      output e_3x3,
      output h_3x3,
      output e_strip,
      output t9_max_strict,
      output t9_max_loose,
      output e3_max_strict,
      output e3_max_loose,
      output t3_max_strict,
      output t3_max_loose,
      output t9_sat,
      output t3_sat,
      output e3_sat
  );

  modport jet(
      input tag,
      input t_centre,
      input t_9x9,
      input t9_max_strict,
      input t9_max_loose,
      input t9_sat
  );

  modport cluster(
      input tag,
      input t_centre,
      input e_centre,
      input t_3x3,
      input t_5x5,
      input e_3x3,
      input h_3x3,
      input e_strip,
      input e3_max_strict,
      input e3_max_loose,
      input t3_max_strict,
      input t3_max_loose,
      input t3_sat,
      input e3_sat
  );
endinterface
