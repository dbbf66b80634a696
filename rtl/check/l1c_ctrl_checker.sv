// Control unit checker

module l1c_ctrl_checker
  import l1c_pkg::*;
  import l1c_ctrl_pkg::*;
(
    input logic                                                        clk_i,
    input logic                                                        rst_ni,
    input logic                                                        psel_i,
    input logic                                                        penable_i,
    input logic                                                        pwrite_i,
    input logic          [    ApbAddrWidth-1:0]                        paddr_i,
    input logic          [    ApbDataWidth-1:0]                        pwdata_i,
    input logic          [    ApbStrbWidth-1:0]                        pstrb_i,
    input logic          [    ApbDataWidth-1:0]                        prdata_i,
    input logic                                                        pready_i,
    input logic                                                        pslverr_i,
    input logic                                                        busy_i,
    input logic                                                        fc_valid_i,
    input logic                                                        cfg_valid_i,
    input logic                                                        switch_request_i,
    input logic                                                        bank_flip_i,
    input logic                                                        l1a_i,
    input logic                                                        readout_enable_i,
    input fc_event_t                                                   fc_event_i,
    input logic                                                        refused_i,
    input logic                                                        drained_i,
    input logic                                                        resync_i,
    input logic                                                        counter_reset_i,
    input logic                                                        rate_close_i,
    input logic          [     RateResults-1:0][   RateCountWidth-1:0] rate_count_i,
    input logic          [    CtrlCounters-1:0][ErrorCounterWidth-1:0] counter_i,
    input logic          [    CtrlCounters-1:0]                        count_i,
    input logic          [    CountLatency-1:0][     CtrlCounters-1:0] clear_i,
    input logic          [EventNumberWidth-1:0]                        event_count_i,
    input logic          [EventNumberWidth-1:0]                        event_number_i,
    input logic                                                        access_write_i,
    input local_reg_e                                                  local_select_i,
    input ctrl_counter_e                                               local_counter_i,
    input logic                                                        local_write_i
);

  // APB master protocol
  penable_in_transfer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);

  access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i |=> psel_i && penable_i);

  enable_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      penable_i
  ) |-> $past(
      psel_i && !penable_i
  ));

  // The write data and strobes hold only in a write, a read may change them in its wait states
  access_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_i |=> psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && (!pwrite_i || $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  )));

  // Exactly two wait states
  two_wait_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i |=> !pready_i ##1 !pready_i ##1 pready_i);

  ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_i |-> psel_i && penable_i);

  error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_i |-> pready_i);

  // Reset values
  ready_low_after_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !pready_i);

  busy_after_reset :
  assert property (@(posedge clk_i) !rst_ni |=> busy_i);

  bus_idle_after_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !cfg_valid_i);

  // Configuration bus requests last one cycle inside a transfer
  request_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_valid_i |=> !cfg_valid_i);

  request_in_transfer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_valid_i |-> psel_i);

  // Bank flips answer a request
  flip_after_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_flip_i |-> switch_request_i);

  // Accepts and busy follow the readout enable
  accept_needs_readout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l1a_i |-> $past(readout_enable_i));

  busy_while_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !readout_enable_i |=> busy_i);

  // Fast commands, decoded and taken
  logic fc_taken;

  assign fc_taken = fc_event_i.strobe && !fc_event_i.double_error && !fc_event_i.phase_ignored;

  fc_bc0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fc_taken && fc_event_i.cmd.bc0);

  fc_l1a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fc_taken && fc_event_i.cmd.l1a);

  fc_resync :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fc_taken && fc_event_i.cmd.resync);

  fc_counter_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fc_taken && fc_event_i.cmd.counter_reset);

  fc_two_commands_in_one_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fc_taken && $countones(
      fc_event_i.cmd
  ) > 1);

  // Fast-command faults, where a double error is the one code that cannot be decoded
  fc_single_error_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fc_event_i.strobe && fc_event_i.single_error);

  fc_unknown_code_ignored :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fc_event_i.strobe && fc_event_i.double_error);

  fc_strobe_off_phase :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fc_event_i.phase_ignored);

  fc_phase_error_raised :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(fc_event_i.phase_error));

  fc_phase_relearned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fc_event_i.relearn);

  fc_accept_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused_i);

  // Bank switch while accepted events are still pending
  bank_switch_with_accepts_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_flip_i && !drained_i);

  // Resync by command or register while accepted events are still pending
  resync_with_accepts_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) resync_i && !drained_i);

  // Rate interval
  rate_interval_closed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rate_close_i);

  // Rate counts saturate instead of wrapping, the rejection sums included
  for (genvar result = 0; result < RateResults; result++) begin : g_rate
    rate_count_never_wraps :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !rate_close_i |=> rate_count_i[result] >= $past(
        rate_count_i[result]
    ));
  end

  rate_rejected_ecal_counted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rate_close_i && rate_count_i[RateRejectEcal] != '0);

  rate_rejected_hcal_counted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rate_close_i && rate_count_i[RateRejectHcal] != '0);

  // APB error and the access right after reset
  apb_error_response :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pready_i && pslverr_i);

  // Starts clear in every simulation, because reset cannot clear it and keep its meaning
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // Mark the first sampled reset, so a past value from before the first edge never counts
  always_ff @(posedge clk_i) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
  end

  apb_access_first_cycle_after_reset :
  cover property (@(posedge clk_i) reset_seen_q && $past(
      !rst_ni
  ) && rst_ni && psel_i && !penable_i);

  reset_during_readout :
  cover property (@(posedge clk_i) reset_seen_q && $past(
      rst_ni
  ) && !rst_ni && $past(
      readout_enable_i
  ));

  // Counts arrive a fixed number of edges after the strobe at the ports
  count_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |count_i |-> $past(
      fc_valid_i, CountLatency
  ));

  // A read returns every count of a strobe up to its setup edge
  event_count_read_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pready_i && !access_write_i && local_select_i == LocalEventCount |->
      prdata_i == ApbDataWidth'(event_count_i));

  // Each accept reaches the readout with the count before its own step
  accept_carries_event_number :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l1a_i |-> event_number_i == $past(
      event_count_i
  ));

  // Number accepts in order from each counter reset, dropped ones included
  logic [EventNumberWidth-1:0] expected_number_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) expected_number_q <= '0;
    else if (counter_reset_i) expected_number_q <= '0;
    else if (l1a_i) expected_number_q <= expected_number_q + 1'b1;
  end

  accepts_numbered_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1a_i |-> event_number_i == expected_number_q);

  // Control error counters at saturation, then cleared by a write
  for (genvar counter = 0; counter < CtrlCounters; counter++) begin : g_counter
    ctrl_counter_read_current :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pready_i && !access_write_i && local_select_i == LocalCounter &&
        local_counter_i == ctrl_counter_e'(counter) |->
        prdata_i == ApbDataWidth'(counter_i[counter]));

    // A write clears every count of a strobe up to its own edge
    ctrl_counter_write_clears :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        local_write_i && local_select_i == LocalCounter &&
        local_counter_i == ctrl_counter_e'(counter) |-> ##(CountLatency + 1)
        counter_i[counter] == '0);

    ctrl_counter_clear_meets_count :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        clear_i[CountLatency-1][counter] && count_i[counter]);

    ctrl_counter_saturated :
    cover property (@(posedge clk_i) disable iff (!rst_ni) counter_i[counter] == '1 && $past(
        counter_i[counter]
    ) != '1);

    ctrl_counter_cleared_at_saturation :
    cover property (@(posedge clk_i) disable iff (!rst_ni) $past(
        counter_i[counter]
    ) == '1 && counter_i[counter] == '0);
  end

endmodule

bind l1c_ctrl l1c_ctrl_checker u_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .paddr_i         (paddr_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .prdata_i        (prdata_o),
    .pready_i        (pready_o),
    .pslverr_i       (pslverr_o),
    .busy_i          (busy_o),
    .fc_valid_i      (fc_valid_i),
    .cfg_valid_i     (cfg_valid),
    .switch_request_i(switch_request),
    .bank_flip_i     (bank_flip),
    .l1a_i           (l1a),
    .readout_enable_i(readout_enable),
    .fc_event_i      (fc_event),
    .refused_i       (refused),
    .drained_i       (fc.drained),
    .resync_i        (fc.resync),
    .counter_reset_i (fc.counter_reset),
    .rate_close_i    (u_rate_counters.close),
    .rate_count_i    (u_rate_counters.count_q),
    .counter_i       (u_regs.counter_q),
    .count_i         (count),
    .clear_i         (u_regs.clear_q),
    .event_count_i   (u_regs.event_count_q),
    .event_number_i  (fc.event_number),
    .access_write_i  (u_apb_slave.write_q),
    .local_select_i  (local_select),
    .local_counter_i (local_counter),
    .local_write_i   (local_write)
);
