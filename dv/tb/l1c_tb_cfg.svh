// Run options

class l1c_tb_cfg;
  string scene = "pileup";
  string test_name = "";
  string config_file = "cfg/default.cfg";
  int unsigned crossings = 0;
  int unsigned seed = 1;
  int eta = 12;
  int phi = 5;
  int et = 240;
  int skew = 8;
  int drop_lane = -1;
  int crc_errors = 0;
  int l1a_mean = 40;
  int burst = 8;
  int window = 5;
  int pre = -1;
  int sink_ready = 50;
  int orbit = 3564;
  bit orbit_set = 0;
  int quadrant = 0;
  int eta_side = 0;
  int verbose = 1;
  bit harsh = 0;
  bit busy_check = 0;
  longint unsigned watchdog = 0;
  string require = "";

  // Timing lanes and rejection
  bit timing = 0;
  int timing_skew = -1;
  int timing_skews[3] = '{-1, -1, -1};
  int skew_all = -1;
  int crc_lane = -1;
  bit unmask_timing = 0;
  bit timing_fill = 0;
  string switch_file = "";
  int oot_mean = -1;
  int reject = -1;

  function void load();
    void'($value$plusargs("SCENE=%s", scene));
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("CONFIG=%s", config_file));
    void'($value$plusargs("N=%d", crossings));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("ETA=%d", eta));
    void'($value$plusargs("PHI=%d", phi));
    void'($value$plusargs("ET=%d", et));
    void'($value$plusargs("SKEW=%d", skew));
    void'($value$plusargs("DROP_LANE=%d", drop_lane));
    void'($value$plusargs("CRC_ERR=%d", crc_errors));
    void'($value$plusargs("L1A_MEAN=%d", l1a_mean));
    void'($value$plusargs("BURST=%d", burst));
    void'($value$plusargs("WINDOW=%d", window));
    void'($value$plusargs("PRE=%d", pre));
    void'($value$plusargs("SINK_READY=%d", sink_ready));
    void'($value$plusargs("ORBIT=%d", orbit));
    void'($value$plusargs("QUADRANT=%d", quadrant));
    void'($value$plusargs("SIDE=%d", eta_side));
    void'($value$plusargs("VERBOSE=%d", verbose));
    harsh = $test$plusargs("HARSH=1");
    busy_check = $test$plusargs("BUSY_CHECK=1");
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    void'($value$plusargs("REQUIRE=%s", require));
    if ($test$plusargs("OOT=1")) scene = "oot";
    timing = $test$plusargs("TIMING=1") || scene == "oot";
    void'($value$plusargs("TIMING_SKEW=%d", timing_skew));
    void'($value$plusargs("SKEW_ALL=%d", skew_all));
    // Take the skews of lanes 24 to 26 one by one, over TIMING_SKEW
    begin
      string lane_skews;
      if ($value$plusargs("TIMING_SKEWS=%s", lane_skews))
        void'($sscanf(lane_skews, "%d,%d,%d", timing_skews[0], timing_skews[1], timing_skews[2]));
    end
    void'($value$plusargs("CRC_LANE=%d", crc_lane));
    unmask_timing = $test$plusargs("UNMASK_TIMING=1");
    timing_fill   = $test$plusargs("TIMING_FILL=1");
    void'($value$plusargs("SWITCH_FILE=%s", switch_file));
    void'($value$plusargs("OOT_MEAN=%d", oot_mean));
    void'($value$plusargs("REJECT=%d", reject));
    if (timing_skew > 16) timing_skew = 16;
    if (skew_all > 16) skew_all = 16;
    foreach (timing_skews[t]) if (timing_skews[t] > 16) timing_skews[t] = 16;
    if (test_name == "") test_name = scene;
    if (skew < 0) skew = 0;
    if (skew > 16) skew = 16;
    if (window < 1) window = 1;
    if (window > 5) window = 5;
    if (pre < 0) pre = window > 2 ? 2 : window - 1;
    if (burst < 1) burst = 1;
    if (l1a_mean < 1) l1a_mean = 1;
    if (sink_ready < 1) sink_ready = 1;
    if (sink_ready > 100) sink_ready = 100;

    // Pick the scene's own orbit length, configuration and length of run
    orbit_set = $test$plusargs("ORBIT=");
    if (!$test$plusargs("CONFIG=") && scene == "saturated") config_file = "cfg/saturated.cfg";
    if (!$test$plusargs("CONFIG=") && scene == "oot") config_file = "cfg/oot.cfg";
    if (crossings == 0) begin
      case (scene)
        "jet", "egamma", "tau", "plateau": crossings = 300;
        "saturated": crossings = 200;
        "links": crossings = 1500;
        "reset": crossings = 1200;
        "readout": crossings = 20000;
        "reconfig": crossings = 3 * orbit + 300;
        "commands": crossings = 2 * orbit + 800;
        default: crossings = 2000;
      endcase
    end
    if (watchdog == 0) watchdog = 10 * longint'(crossings) + 10 * longint'(orbit) + 200000;
  endfunction

  function void show();
    $display("[tb] test %s scene %s crossings %0d seed %0d orbit %0d", test_name, scene, crossings,
             seed, orbit);
    $display("[tb] object eta %0d phi %0d et %0d, skew %0d drop_lane %0d crc_errors %0d", eta, phi,
             et, skew, drop_lane, crc_errors);
    $display("[tb] l1a_mean %0d burst %0d window %0d pre %0d sink_ready %0d%%", l1a_mean, burst,
             window, pre, sink_ready);
    if (timing)
      $display(
          "[tb] timing lanes send, skew %0d, tower skew %0d, CRC lane %0d, unmask after reset %0d, every bit set %0d",
          timing_skew,
          skew_all,
          crc_lane,
          unmask_timing,
          timing_fill
      );
    if (timing && timing_skews[0] >= 0)
      $display("[tb] timing lane skews %0d, %0d and %0d", timing_skews[0], timing_skews[1],
               timing_skews[2]);
    if (switch_file != "") $display("[tb] bank switch to %s at crossing zero", switch_file);
    if (oot_mean >= 0 || reject >= 0)
      $display("[tb] out-of-time mean %0d%%, rejection %0d", oot_mean, reject);
    if (require != "") $display("[tb] required by the test: %s", require);
  endfunction
endclass
