// Testbench classes

package l1c_tb_pkg;
  `include "l1c_tb_dpi.svh"
  `include "l1c_tb_util.svh"
  `include "l1c_tb_cfg.svh"
  `include "l1c_tower_store.svh"
  `include "l1c_lane_phy.svh"
  `include "l1c_fc_source.svh"
  `include "l1c_fc_ref.svh"
  `include "l1c_apb_driver.svh"
  `include "l1c_axi_sink.svh"
  `include "l1c_cluster_ref.svh"
  `include "l1c_jet_ref.svh"
  `include "l1c_frame_checker.svh"
  `include "l1c_scoreboard.svh"
  `include "l1c_sums_ref.svh"
  `include "l1c_spy_test.svh"
  `include "l1c_rate_test.svh"
  `include "l1c_strobe_test.svh"
  `include "l1c_reg_test.svh"
  `include "l1c_env_base.svh"
  `include "l1c_env.svh"
endpackage
