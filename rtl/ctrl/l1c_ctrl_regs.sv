// Control registers, bank switch and global counters

module l1c_ctrl_regs
  import l1c_pkg::*;
  import l1c_ctrl_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  local_reg_e                           select_i,
    input  ctrl_counter_e                        counter_i,
    input  logic                                 write_i,
    input  logic          [    ApbDataWidth-1:0] wdata_i,
    output logic          [    ApbDataWidth-1:0] rdata_o,
    input  logic                                 aligned_i,
    input  logic                                 realign_needed_i,
    input  logic                                 phase_error_i,
    input  logic                                 busy_i,
    input  logic                                 bc0_seen_next_i,
    input  logic                                 resync_active_i,
    input  crossing_t                            crossing_next_i,
    input  logic          [ OrbitCountWidth-1:0] orbit_next_i,
    input  logic          [    CtrlCounters-1:0] count_i,
    input  logic                                 event_step_i,
    input  logic                                 event_clear_i,
    input  logic                                 bank_flip_i,
    output logic          [EventNumberWidth-1:0] event_number_o,
    output logic                                 readout_enable_o,
    output logic          [   QuadrantWidth-1:0] quadrant_o,
    output logic                                 eta_side_o,
    output crossing_t                            orbit_length_o,
    output logic          [    RelearnWidth-1:0] relearn_o,
    output logic                                 resync_request_o,
    output logic                                 counter_reset_request_o,
    output logic                                 switch_request_o,
    output logic                                 switch_pending_o,
    output logic                                 active_bank_next_o
);

  localparam int unsigned DrainWidth = $clog2(BankDrainCycles);
  // Delay busy and the link status by two edges, so that a late read returns busy_o as sampled
  // at the setup edge and the link status that has left the receiver by then
  localparam int unsigned StatusDelay = 2;

  logic                                                    readout_enable_q;
  logic      [     RegionWidth-1:0]                        region_q;
  crossing_t                                               orbit_length_q;
  logic      [    RelearnWidth-1:0]                        relearn_q;
  logic                                                    resync_request_q;
  logic                                                    counter_reset_request_q;
  logic                                                    switch_request_q;
  logic                                                    pending_q;
  logic                                                    draining_q;
  logic      [      DrainWidth-1:0]                        drain_q;
  logic                                                    active_bank_q;
  logic      [    CtrlCounters-1:0][ErrorCounterWidth-1:0] counter_q;
  logic      [    CtrlCounters-1:0][ErrorCounterWidth-1:0] counter_next;
  logic      [    CountLatency-1:0][     CtrlCounters-1:0] clear_q;
  logic      [EventNumberWidth-1:0]                        event_count_q;
  logic      [EventNumberWidth-1:0]                        event_count_next;
  logic      [EventNumberWidth-1:0]                        event_number_q;
  logic                                                    counter_reset_late_q;
  logic                                                    pending_clear;
  logic                                                    switch_taken;
  logic                                                    pending_read_q;
  logic                                                    active_read_q;
  logic      [     StatusDelay-1:0]                        busy_delay_q;
  logic      [     StatusDelay-1:0]                        aligned_delay_q;
  logic      [     StatusDelay-1:0]                        realign_delay_q;

  logic                                                    write_control;
  logic      [    ApbDataWidth-1:0]                        status;

  assign write_control = write_i && (select_i == LocalControl);

  // Hold the plain registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      readout_enable_q        <= 1'b0;
      region_q                <= '0;
      orbit_length_q          <= crossing_t'(OrbitLengthDefault);
      relearn_q               <= FcRelearnDefault;
      resync_request_q        <= 1'b0;
      counter_reset_request_q <= 1'b0;
      counter_reset_late_q    <= 1'b0;
    end else begin
      resync_request_q        <= write_control && wdata_i[ControlResync];
      counter_reset_request_q <= write_control && wdata_i[ControlCounterReset];
      // Pass a counter reset on one edge late, so that it meets the accept and BC0 of the
      // strobe sampled at the write's own edge and clears them too
      counter_reset_late_q    <= counter_reset_request_q;
      if (write_control) begin
        readout_enable_q <= wdata_i[ControlReadoutEnable];
      end
      if (write_i && select_i == LocalRegion) begin
        region_q <= wdata_i[RegionWidth-1:0];
      end
      if (write_i && select_i == LocalOrbitLength) begin
        orbit_length_q <= wdata_i[CrossingWidth-1:0];
      end
      if (write_i && select_i == LocalFcConfig) begin
        relearn_q <= wdata_i[RelearnWidth-1:0];
      end
    end
  end

  // Switch banks at the receiver's flip and drain the old bank. A request that lands on the
  // edge at which pending clears is taken.
  assign pending_clear = draining_q && drain_q == '0;
  assign switch_taken = write_i && select_i == LocalBankSwitch && wdata_i[BankSwitchRequest] &&
      (!pending_q || pending_clear);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      switch_request_q <= 1'b0;
      pending_q        <= 1'b0;
      draining_q       <= 1'b0;
      drain_q          <= '0;
      active_bank_q    <= 1'b0;
    end else begin
      if (switch_taken) begin
        pending_q        <= 1'b1;
        switch_request_q <= 1'b1;
      end else if (pending_clear) begin
        pending_q <= 1'b0;
      end
      if (bank_flip_i && switch_request_q) begin
        switch_request_q <= 1'b0;
        active_bank_q    <= !active_bank_q;
        draining_q       <= 1'b1;
        drain_q          <= DrainWidth'(BankDrainCycles - 1);
      end else if (draining_q) begin
        if (drain_q == '0) begin
          draining_q <= 1'b0;
        end else begin
          drain_q <= drain_q - 1'b1;
        end
      end
    end
  end

  // Delay the status sources to the edge of a late read
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_read_q  <= 1'b0;
      active_read_q   <= 1'b0;
      busy_delay_q    <= '1;
      aligned_delay_q <= '0;
      realign_delay_q <= '0;
    end else begin
      pending_read_q  <= pending_q;
      active_read_q   <= active_bank_q;
      busy_delay_q    <= {busy_delay_q[StatusDelay-2:0], busy_i};
      aligned_delay_q <= {aligned_delay_q[StatusDelay-2:0], aligned_i};
      realign_delay_q <= {realign_delay_q[StatusDelay-2:0], realign_needed_i};
    end
  end

  // Hold a counter write until the counts of strobes up to its own edge have arrived, so the
  // write clears them and none that came later
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      for (int unsigned index = 0; index < CtrlCounters; index++) begin
        clear_q[0][index] <= write_i && select_i == LocalCounter &&
            counter_i == ctrl_counter_e'(index);
      end
      for (int unsigned stage = 1; stage < CountLatency; stage++) begin
        clear_q[stage] <= clear_q[stage-1];
      end
    end
  end

  // Count events, any write clears
  always_comb begin
    for (int unsigned index = 0; index < CtrlCounters; index++) begin
      counter_next[index] = counter_q[index];
      if (clear_q[CountLatency-1][index]) begin
        counter_next[index] = '0;
      end else if (count_i[index] && counter_q[index] != '1) begin
        counter_next[index] = counter_q[index] + 1'b1;
      end
    end
  end

  // Number the accepts for EVENT_COUNT in step with the counters
  always_comb begin
    event_count_next = event_count_q;
    if (event_clear_i) begin
      event_count_next = '0;
    end else if (event_step_i) begin
      event_count_next = event_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      counter_q     <= '0;
      event_count_q <= '0;
    end else begin
      counter_q     <= counter_next;
      event_count_q <= event_count_next;
    end
  end

  // Hand each accept its number with the accept pulse, the count before its own step
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      event_number_q <= '0;
    end else if (event_step_i) begin
      event_number_q <= event_count_q;
    end
  end

  // Assemble the status word for a late read
  always_comb begin
    status = '0;
    status[StatusAligned] = aligned_delay_q[StatusDelay-1];
    status[StatusRealignNeeded] = realign_delay_q[StatusDelay-1];
    status[StatusFcPhaseError] = phase_error_i;
    status[StatusBusy] = busy_delay_q[StatusDelay-1];
    status[StatusBc0Seen] = bc0_seen_next_i;
    status[StatusSwitchPending] = pending_read_q;
    status[StatusActiveBank] = active_read_q;
    status[StatusResyncActive] = resync_active_i;
  end

  // Select the read value. The counters and the timebase give their next values, which the APB
  // slave takes at the end of the access, when the effects of strobes up to the setup edge have
  // arrived.
  always_comb begin
    rdata_o = '0;
    case (select_i)
      LocalNone: rdata_o = '0;
      LocalId: rdata_o = IdValue;
      LocalVersion: rdata_o = VersionValue;
      LocalControl: rdata_o[ControlReadoutEnable] = readout_enable_q;
      LocalStatus: rdata_o = status;
      LocalRegion: rdata_o[RegionWidth-1:0] = region_q;
      LocalOrbitLength: rdata_o[CrossingWidth-1:0] = orbit_length_q;
      LocalBankSwitch: begin
        rdata_o[BankSwitchRequest] = pending_read_q;
        rdata_o[BankSwitchActive]  = active_read_q;
      end
      LocalFcConfig: rdata_o[RelearnWidth-1:0] = relearn_q;
      LocalOrbitCount: rdata_o = orbit_next_i;
      LocalCrossing: rdata_o[CrossingWidth-1:0] = crossing_next_i;
      LocalCounter: rdata_o = ApbDataWidth'(counter_next[counter_i]);
      LocalEventCount: rdata_o = ApbDataWidth'(event_count_next);
      default: rdata_o = '0;
    endcase
  end

  assign readout_enable_o = readout_enable_q;
  assign quadrant_o = region_q[RegionQuadrantLsb+:QuadrantWidth];
  assign eta_side_o = region_q[RegionEtaSide];
  assign orbit_length_o = orbit_length_q;
  assign relearn_o = relearn_q;
  assign resync_request_o = resync_request_q;
  assign counter_reset_request_o = counter_reset_late_q;
  assign switch_request_o = switch_request_q;
  assign switch_pending_o = pending_read_q;
  assign active_bank_next_o = active_bank_q ^ (bank_flip_i && switch_request_q);
  assign event_number_o = event_number_q;

endmodule
