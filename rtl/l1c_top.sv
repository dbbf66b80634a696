// Cassis-L1CT top level

module l1c_top
  import l1c_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Input lanes
    input logic [InputLanes-1:0]                    rx_valid_i,
    input logic [InputLanes-1:0]                    rx_ctrl_i,
    input logic [InputLanes-1:0][LaneWordWidth-1:0] rx_data_i,

    // Output lanes
    output logic [OutputLanes-1:0]                    tx_valid_o,
    output logic [OutputLanes-1:0]                    tx_ctrl_o,
    output logic [OutputLanes-1:0][LaneWordWidth-1:0] tx_data_o,

    // Fast commands
    input logic                   fc_valid_i,
    input logic [FcWordWidth-1:0] fc_word_i,

    // Readout
    output logic                 busy_o,
    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [AxisWidth-1:0] m_axis_tdata_o,
    output logic                 m_axis_tlast_o,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [CfgAddrWidth-1:0] paddr_i,
    input  logic [CfgDataWidth-1:0] pwdata_i,
    input  logic [ApbStrbWidth-1:0] pstrb_i,
    output logic [CfgDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o
);

  l1c_cfg_if cfg ();
  l1c_fc_if fc ();
  l1c_raw_if raw ();
  l1c_tower_if towers ();
  l1c_timing_count_if timing_count ();
  l1c_site_if site ();
  l1c_rho_if rho_bus ();
  l1c_jet_cand_if jet_cand ();
  l1c_obj_if jets ();
  l1c_obj_if egamma ();
  l1c_obj_if tau ();
  l1c_cluster_if egamma_cand ();
  l1c_cluster_if tau_cand ();
  l1c_sums_if sums ();
  l1c_link_status_if link_status ();
  l1c_record_if record ();
  l1c_spy_if spy_bus ();

  logic [CfgUnits-1:0][CfgDataWidth-1:0] unit_rdata;
  logic spy_busy;

  // Control and configuration
  l1c_ctrl u_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .fc_valid_i  (fc_valid_i),
      .fc_word_i   (fc_word_i),
      .busy_o      (busy_o),
      .cfg         (cfg.ctrl),
      .unit_rdata_i(unit_rdata),
      .fc          (fc.ctrl),
      .link        (link_status.ctrl),
      .record      (record.monitor),
      .spy_busy_i  (spy_busy)
  );

  // Lane receivers and deskew
  l1c_link_rx u_link_rx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rx_valid_i (rx_valid_i),
      .rx_ctrl_i  (rx_ctrl_i),
      .rx_data_i  (rx_data_i),
      .cfg        (cfg.unit),
      .cfg_rdata_o(unit_rdata[CfgLinkRx]),
      .raw        (raw.source),
      .status     (link_status.source),
      .spy        (spy_bus.source)
  );

  // Tower calibration
  l1c_tower_cal u_tower_cal (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg         (cfg.unit),
      .cfg_rdata_o (unit_rdata[CfgTowerCal]),
      .raw         (raw.sink),
      .tower       (towers.source),
      .timing_count(timing_count.source)
  );

  // Pileup density
  l1c_pileup u_pileup (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg        (cfg.unit),
      .cfg_rdata_o(unit_rdata[CfgPileup]),
      .tower      (towers.pileup),
      .rho        (rho_bus.source)
  );

  // Window sums and maxima
  l1c_window u_window (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cfg   (cfg.unit),
      .tower (towers.window),
      .site  (site.source)
  );

  // Jets
  l1c_jet_finder u_jet_finder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg        (cfg.unit),
      .cfg_rdata_o(unit_rdata[CfgJetFinder]),
      .site       (site.jet),
      .rho        (rho_bus.sink),
      .cand       (jet_cand.source)
  );

  l1c_jet_sort u_jet_sort (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cand  (jet_cand.sort),
      .jets  (jets.source)
  );

  // e/γ and τ candidates
  l1c_cluster u_cluster (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg        (cfg.unit),
      .cfg_rdata_o(unit_rdata[CfgCluster]),
      .site       (site.cluster),
      .egamma     (egamma_cand.source),
      .tau        (tau_cand.source)
  );

  l1c_merge_sort u_egamma_sort (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cand   (egamma_cand.sort),
      .rho    (rho_bus.sink),
      .objects(egamma.source)
  );

  l1c_merge_sort u_tau_sort (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cand   (tau_cand.sort),
      .rho    (rho_bus.sink),
      .objects(tau.source)
  );

  // Energy sums
  l1c_energy_sums u_energy_sums (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg        (cfg.unit),
      .cfg_rdata_o(unit_rdata[CfgSums]),
      .tower      (towers.sums),
      .jet_cand   (jet_cand.sums),
      .sums       (sums.source)
  );

  // Output lanes
  l1c_out_framer u_out_framer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .timing      (raw.timing),
      .jets        (jets.sink),
      .egamma      (egamma.sink),
      .tau         (tau.sink),
      .sums        (sums.sink),
      .status      (link_status.framer),
      .timing_count(timing_count.framer),
      .tx_valid_o  (tx_valid_o),
      .tx_ctrl_o   (tx_ctrl_o),
      .tx_data_o   (tx_data_o),
      .record      (record.source)
  );

  // Latency ring and readout
  l1c_readout u_readout (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg            (cfg.unit),
      .cfg_rdata_o    (unit_rdata[CfgReadout]),
      .fc             (fc.readout),
      .record         (record.sink),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o)
  );

  // Input spy buffer
  l1c_spy u_spy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg        (cfg.unit),
      .cfg_rdata_o(unit_rdata[CfgSpy]),
      .spy        (spy_bus.spy),
      .busy_o     (spy_busy)
  );

endmodule
