// Control unit

module l1c_ctrl
  import l1c_pkg::*;
  import l1c_ctrl_pkg::*;
(
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic                                                        psel_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // A transfer starts on PSEL, PENABLE goes to the protocol checker only
    input  logic                                                        penable_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                        pwrite_i,
    input  logic                   [ApbAddrWidth-1:0]                   paddr_i,
    input  logic                   [ApbDataWidth-1:0]                   pwdata_i,
    input  logic                   [ApbStrbWidth-1:0]                   pstrb_i,
    output logic                   [ApbDataWidth-1:0]                   prdata_o,
    output logic                                                        pready_o,
    output logic                                                        pslverr_o,
    input  logic                                                        fc_valid_i,
    input  logic                   [ FcWordWidth-1:0]                   fc_word_i,
    output logic                                                        busy_o,
           l1c_cfg_if.ctrl                                              cfg,
    input  logic                   [    CfgUnits-1:0][CfgDataWidth-1:0] unit_rdata_i,
           l1c_fc_if.ctrl                                               fc,
           l1c_link_status_if.ctrl                                      link,
           l1c_record_if.monitor                                        record,
    input  logic                                                        spy_busy_i
);

  logic                                 cfg_valid;
  logic                                 cfg_write;
  logic          [    CfgAddrWidth-1:0] cfg_addr;
  logic          [    CfgDataWidth-1:0] cfg_wdata;
  logic                                 cfg_bank;
  logic          [    CfgDataWidth-1:0] unit_rdata;
  local_reg_e                           local_select;
  ctrl_counter_e                        local_counter;
  logic          [    ApbDataWidth-1:0] local_rdata;
  logic          [    ApbDataWidth-1:0] regs_rdata;
  logic          [    ApbDataWidth-1:0] rate_rdata;
  logic                                 local_write;
  logic          [    ApbDataWidth-1:0] local_wdata;

  logic                                 readout_enable;
  logic          [   QuadrantWidth-1:0] quadrant;
  logic                                 eta_side;
  crossing_t                            orbit_length;
  logic          [    RelearnWidth-1:0] relearn;
  logic                                 resync_request;
  logic                                 counter_reset_request;
  logic                                 switch_request;
  logic                                 switch_pending;
  logic                                 active_bank_next;

  fc_event_t                            fc_event;
  logic                                 phase_error;
  crossing_t                            crossing_next;
  logic          [ OrbitCountWidth-1:0] orbit_next;
  logic                                 bc0_seen_next;
  logic                                 resync_active;
  logic                                 realign;
  logic                                 resync;
  logic                                 counter_reset;
  logic                                 l1a;
  crossing_t                            l1a_crossing;
  logic          [ OrbitCountWidth-1:0] l1a_orbit;
  logic                                 accepted;
  logic                                 counter_clear;
  logic                                 refused;
  logic                                 bc0_wrong;
  logic          [    CtrlCounters-1:0] count;
  logic                                 bank_flip;
  logic          [EventNumberWidth-1:0] event_number;
  logic                                 enabled_q;
  logic                                 busy_q;

  // Collect the read data of every unit
  always_comb begin
    unit_rdata = '0;
    for (int unsigned unit = 0; unit < CfgUnits; unit++) begin
      unit_rdata |= unit_rdata_i[unit];
    end
  end

  l1c_apb_slave u_apb_slave (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .cfg_valid_o     (cfg_valid),
      .cfg_write_o     (cfg_write),
      .cfg_addr_o      (cfg_addr),
      .cfg_wdata_o     (cfg_wdata),
      .cfg_bank_o      (cfg_bank),
      .unit_rdata_i    (unit_rdata),
      .local_select_o  (local_select),
      .local_counter_o (local_counter),
      .local_rdata_i   (local_rdata),
      .local_write_o   (local_write),
      .local_wdata_o   (local_wdata),
      .readout_enable_i(readout_enable),
      .switch_pending_i(switch_pending),
      .active_bank_i   (active_bank_next),
      .spy_busy_i      (spy_busy_i)
  );

  assign bank_flip = link.bank_flip;

  // Gather the event pulses for the counters
  always_comb begin
    count = '0;
    count[CountRefused] = refused;
    count[CountFcSingle] = fc_event.single_error;
    count[CountFcDouble] = fc_event.double_error;
    count[CountFcPhase] = fc_event.phase_ignored;
    count[CountBc0] = bc0_wrong;
    count[CountL1a] = accepted;
  end

  l1c_ctrl_regs u_regs (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .select_i               (local_select),
      .counter_i              (local_counter),
      .write_i                (local_write),
      .wdata_i                (local_wdata),
      .rdata_o                (regs_rdata),
      .aligned_i              (link.aligned),
      .realign_needed_i       (link.realign_needed),
      .phase_error_i          (phase_error),
      .busy_i                 (busy_q),
      .bc0_seen_next_i        (bc0_seen_next),
      .resync_active_i        (resync_active),
      .crossing_next_i        (crossing_next),
      .orbit_next_i           (orbit_next),
      .count_i                (count),
      .event_step_i           (accepted),
      .event_clear_i          (counter_clear),
      .bank_flip_i            (bank_flip),
      .event_number_o         (event_number),
      .readout_enable_o       (readout_enable),
      .quadrant_o             (quadrant),
      .eta_side_o             (eta_side),
      .orbit_length_o         (orbit_length),
      .relearn_o              (relearn),
      .resync_request_o       (resync_request),
      .counter_reset_request_o(counter_reset_request),
      .switch_request_o       (switch_request),
      .switch_pending_o       (switch_pending),
      .active_bank_next_o     (active_bank_next)
  );

  l1c_fc_decoder u_fc_decoder (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fc_valid_i   (fc_valid_i),
      .fc_word_i    (fc_word_i),
      .relearn_i    (relearn),
      .event_o      (fc_event),
      .phase_error_o(phase_error)
  );

  l1c_timebase u_timebase (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .event_i                (fc_event),
      .readout_enable_i       (readout_enable),
      .resync_request_i       (resync_request),
      .counter_reset_request_i(counter_reset_request),
      .orbit_length_i         (orbit_length),
      .aligned_i              (link.aligned),
      .align_done_i           (link.align_done),
      .drained_i              (fc.drained),
      .crossing_next_o        (crossing_next),
      .orbit_next_o           (orbit_next),
      .bc0_seen_next_o        (bc0_seen_next),
      .resync_active_o        (resync_active),
      .realign_o              (realign),
      .resync_o               (resync),
      .counter_reset_o        (counter_reset),
      .l1a_o                  (l1a),
      .l1a_crossing_o         (l1a_crossing),
      .l1a_orbit_o            (l1a_orbit),
      .accepted_o             (accepted),
      .counter_clear_o        (counter_clear),
      .refused_o              (refused),
      .bc0_wrong_o            (bc0_wrong)
  );

  // Only the leading ET of each class and the rejected counts are taken from the record
  logic unused_record;
  assign unused_record = ^{record.serial, record.crossing, record.word};

  // Count rates over whole intervals of orbits
  l1c_rate_counters u_rate_counters (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .select_i       (local_select),
      .write_i        (local_write),
      .wdata_i        (local_wdata),
      .rdata_o        (rate_rdata),
      .bc0_i          (fc_event.strobe && fc_event.cmd.bc0),
      .l1a_i          (l1a),
      .dropped_i      (fc.dropped),
      .event_sent_i   (fc.event_sent),
      .busy_i         (busy_q),
      .record_valid_i (record.valid),
      .jet_et_i       (record.word[RecordJetWord][EtWidth-1:0]),
      .egamma_et_i    (record.word[RecordEgammaWord][EtWidth-1:0]),
      .tau_et_i       (record.word[RecordTauWord][EtWidth-1:0]),
      .rejected_ecal_i(record.word[RecordRejectedWord][TimingCountWidth-1:0]),
      .rejected_hcal_i(record.word[RecordRejectedWord][RecordHcalLsb+:TimingCountWidth])
  );

  assign local_rdata = regs_rdata | rate_rdata;

  // Raise busy in reset and whenever accepts cannot be served. Busy rises one edge after the
  // readout is disabled and falls two edges after it is enabled. The wait for the first BC0
  // follows the flag ahead of its register, so that a relearn, which clears the flag, holds busy
  // without a gap in the cycle the phase error ends.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enabled_q <= 1'b0;
      busy_q    <= 1'b1;
    end else begin
      enabled_q <= readout_enable;
      busy_q <= resync_active || !readout_enable || !enabled_q || phase_error || !bc0_seen_next ||
          fc.busy;
    end
  end

  assign busy_o = busy_q;

  // Drive the configuration bus
  assign cfg.valid = cfg_valid;
  assign cfg.write = cfg_write;
  assign cfg.addr = cfg_addr;
  assign cfg.wdata = cfg_wdata;
  assign cfg.bank = cfg_bank;
  assign cfg.quadrant = quadrant;
  assign cfg.eta_side = eta_side;
  assign cfg.orbit_length = orbit_length;
  assign cfg.realign = realign;
  assign cfg.switch_request = switch_request;

  // Drive the fast-command outputs
  assign fc.l1a = l1a;
  assign fc.l1a_crossing = l1a_crossing;
  assign fc.event_number = event_number;
  assign fc.orbit_count = l1a_orbit;
  assign fc.resync = resync;
  assign fc.counter_reset = counter_reset;

endmodule
