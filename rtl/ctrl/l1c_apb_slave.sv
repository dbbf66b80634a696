// APB slave and configuration bus master

module l1c_apb_slave
  import l1c_pkg::*;
  import l1c_ctrl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             psel_i,
    input  logic                             pwrite_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Address bits 1 and 0 are ignored
    input  logic          [ApbAddrWidth-1:0] paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [ApbDataWidth-1:0] pwdata_i,
    input  logic          [ApbStrbWidth-1:0] pstrb_i,
    output logic          [ApbDataWidth-1:0] prdata_o,
    output logic                             pready_o,
    output logic                             pslverr_o,
    output logic                             cfg_valid_o,
    output logic                             cfg_write_o,
    output logic          [CfgAddrWidth-1:0] cfg_addr_o,
    output logic          [CfgDataWidth-1:0] cfg_wdata_o,
    output logic                             cfg_bank_o,
    input  logic          [CfgDataWidth-1:0] unit_rdata_i,
    output local_reg_e                       local_select_o,
    output ctrl_counter_e                    local_counter_o,
    input  logic          [ApbDataWidth-1:0] local_rdata_i,
    output logic                             local_write_o,
    output logic          [ApbDataWidth-1:0] local_wdata_o,
    input  logic                             readout_enable_i,
    input  logic                             switch_pending_i,
    input  logic                             active_bank_i,
    input  logic                             spy_busy_i
);

  // Map a byte address onto its register class
  function automatic reg_decode_t decode_address(logic [ApbAddrWidth-1:2] addr);
    reg_decode_t                    result;
    logic        [CfgAddrWidth-1:0] word;
    logic        [CfgAddrWidth-1:0] banked;
    word = {addr, 2'b00};
    result = '0;
    result.select = LocalNone;
    result.counter_index = CountRefused;
    result.bus_addr = word;
    banked = word;
    if (word >= RegMirrorBase && word < RegMirrorEnd) begin
      banked = word - RegMirrorOffset;
      result.mirror = 1'b1;
      result.read_only = 1'b1;
      result.bus_addr = banked;
    end
    if ((banked >= RegBankedBase && banked < RegBankedScalarEnd) ||
        (banked >= RegJetScale && banked < RegJetScaleEnd) ||
        (banked >= RegCalEcal && banked < RegBankedEnd)) begin
      result.mapped = 1'b1;
      result.banked = !result.mirror;
    end else if (word >= RegLaneCounters && word < RegLaneCountersEnd) begin
      result.mapped  = 1'b1;
      result.counter = 1'b1;
    end else begin
      result.mapped = 1'b1;
      result.local_reg = 1'b1;
      case (word)
        RegId: begin
          result.select = LocalId;
          result.read_only = 1'b1;
        end
        RegVersion: begin
          result.select = LocalVersion;
          result.read_only = 1'b1;
        end
        RegControl:                 result.select = LocalControl;
        RegStatus: begin
          result.select = LocalStatus;
          result.read_only = 1'b1;
        end
        RegRegion: begin
          result.select = LocalRegion;
          result.run_locked = 1'b1;
        end
        RegOrbitLength: begin
          result.select = LocalOrbitLength;
          result.run_locked = 1'b1;
          result.orbit_length = 1'b1;
        end
        RegBankSwitch:              result.select = LocalBankSwitch;
        RegFcConfig:                result.select = LocalFcConfig;
        RegOrbitCount: begin
          result.select = LocalOrbitCount;
          result.read_only = 1'b1;
        end
        RegCrossing: begin
          result.select = LocalCrossing;
          result.read_only = 1'b1;
        end
        RegCntL1a, RegCntRefused, RegCntFcSingle, RegCntFcDouble, RegCntFcPhase, RegCntBc0: begin
          result.select  = LocalCounter;
          result.counter = 1'b1;
          case (word)
            RegCntL1a:      result.counter_index = CountL1a;
            RegCntRefused:  result.counter_index = CountRefused;
            RegCntFcSingle: result.counter_index = CountFcSingle;
            RegCntFcDouble: result.counter_index = CountFcDouble;
            RegCntFcPhase:  result.counter_index = CountFcPhase;
            default:        result.counter_index = CountBc0;
          endcase
        end
        RegEventCount: begin
          result.select = LocalEventCount;
          result.read_only = 1'b1;
        end
        RegLaneMask, RegLockConfig: result.local_reg = 1'b0;
        RegL1aLatency: begin
          result.local_reg  = 1'b0;
          result.run_locked = 1'b1;
        end
        RegBusyLevels: begin
          result.local_reg   = 1'b0;
          result.run_locked  = 1'b1;
          result.busy_levels = 1'b1;
        end
        RegWindow: begin
          result.local_reg  = 1'b0;
          result.run_locked = 1'b1;
          result.window     = 1'b1;
        end
        RegLaneLocked, RegLaneAligned: begin
          result.local_reg = 1'b0;
          result.read_only = 1'b1;
        end
        RegSpyControl, RegSpyStart: result.local_reg = 1'b0;
        RegSpyStatus: begin
          result.local_reg = 1'b0;
          result.read_only = 1'b1;
        end
        RegSpyAddr: begin
          result.local_reg = 1'b0;
          result.spy_addr  = 1'b1;
        end
        RegSpyData: begin
          result.local_reg = 1'b0;
          result.read_only = 1'b1;
          result.spy_data  = 1'b1;
        end
        RegRateInterval:            result.select = LocalRateInterval;
        RegRateJetThr:              result.select = LocalRateJetThr;
        RegRateEgThr:               result.select = LocalRateEgThr;
        RegRateTauThr:              result.select = LocalRateTauThr;
        RegRateStatus, RegRateJet, RegRateEgamma, RegRateTau, RegRateL1a, RegRateEvents,
        RegRateDropped, RegRateBusy, RegRateRejectEcal, RegRateRejectHcal: begin
          result.read_only = 1'b1;
          case (word)
            RegRateStatus:     result.select = LocalRateStatus;
            RegRateJet:        result.select = LocalRateJet;
            RegRateEgamma:     result.select = LocalRateEgamma;
            RegRateTau:        result.select = LocalRateTau;
            RegRateL1a:        result.select = LocalRateL1a;
            RegRateEvents:     result.select = LocalRateEvents;
            RegRateDropped:    result.select = LocalRateDropped;
            RegRateBusy:       result.select = LocalRateBusy;
            RegRateRejectEcal: result.select = LocalRateRejectEcal;
            default:           result.select = LocalRateRejectHcal;
          endcase
        end
        RegCntDropped, RegCntNoData, RegCntAlignment: begin
          result.local_reg = 1'b0;
          result.counter   = 1'b1;
        end
        default: begin
          result.mapped = 1'b0;
          result.local_reg = 1'b0;
        end
      endcase
    end
    return result;
  endfunction

  apb_state_e                         state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The mirror, counter and spy data flags are needed only in the setup phase
  reg_decode_t                        decode_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               write_q;
  logic        [    ApbDataWidth-1:0] wdata_q;
  logic        [    ApbStrbWidth-1:0] strb_q;
  logic                               bank_q;
  logic        [    ApbDataWidth-1:0] local_rdata_q;
  logic        [    ApbDataWidth-1:0] local_old;
  logic        [    ApbDataWidth-1:0] read_value;
  logic                               late_read;
  logic                               pready_q;
  logic                               pslverr_q;
  logic        [    ApbDataWidth-1:0] prdata_q;
  logic                               cfg_valid_q;
  logic                               cfg_write_q;
  logic        [    CfgAddrWidth-1:0] cfg_addr_q;
  logic        [    CfgDataWidth-1:0] cfg_wdata_q;
  logic                               cfg_bank_q;
  logic                               local_write_q;
  logic        [    ApbDataWidth-1:0] local_wdata_q;

  reg_decode_t                        decode;
  logic                               setup;
  logic                               fetch;
  logic        [    ApbDataWidth-1:0] byte_mask;
  logic        [    ApbDataWidth-1:0] old_value;
  logic        [    ApbDataWidth-1:0] merged;
  logic        [WindowFieldWidth-1:0] window_length;
  logic        [WindowFieldWidth-1:0] window_pre;
  logic                               window_bad;
  logic                               orbit_short;
  logic        [  BusyFieldWidth-1:0] busy_high;
  logic        [  BusyFieldWidth-1:0] busy_low;
  logic                               busy_bad;
  logic                               spy_refused;
  logic                               spy_refused_q;
  logic                               spy_addr_bad;
  logic                               error;

  // Decode the address in the setup phase
  assign decode = decode_address(paddr_i[ApbAddrWidth-1:2]);

  // Start on any selected cycle while idle. A master left in its access phase by a reset is
  // then answered instead of waiting forever.
  assign setup = (state_q == ApbIdle) && psel_i;

  // Refuse a spy data read while the spy buffer captures. The read never reaches the bus, so the
  // spy does not step its position.
  assign spy_refused = decode.spy_data && !pwrite_i && spy_busy_i;

  // Fetch the old value of a unit register for reads and partial writes
  assign fetch = decode.mapped && !decode.local_reg && !spy_refused &&
      (!pwrite_i || (pstrb_i != '1 && !decode.counter && !decode.read_only));

  // Merge the written bytes into the old value
  always_comb begin
    for (int unsigned lane = 0; lane < ApbStrbWidth; lane++) begin
      byte_mask[8*lane+:8] = {8{strb_q[lane]}};
    end
  end
  // Merge a partial BANK_SWITCH write with zeros, so that the pending bit read back is never
  // written back as a request
  assign local_old = (decode_q.select == LocalBankSwitch) ? '0 : local_rdata_q;
  assign old_value = decode_q.local_reg ? local_old : unit_rdata_i;
  assign merged = (old_value & ~byte_mask) | (wdata_q & byte_mask);

  // Check the value-dependent errors
  assign window_length = merged[WindowLengthLsb+:WindowFieldWidth];
  assign window_pre = merged[WindowPreLsb+:WindowFieldWidth];
  assign window_bad = (window_length == '0) || (window_length > WindowFieldWidth'(MaxWindow)) ||
      (window_pre >= window_length);
  assign orbit_short = merged[CrossingWidth-1:0] < CrossingWidth'(OrbitLengthMin);

  // Keep the busy levels below the descriptor queue, so no accept is dropped with busy low
  assign busy_high = merged[BusyHighLsb+:BusyFieldWidth];
  assign busy_low = merged[BusyLowLsb+:BusyFieldWidth];
  assign busy_bad = (busy_high > BusyFieldWidth'(BusyHighMax)) || (busy_low >= busy_high);

  // Keep the spy read position inside the buffer
  assign spy_addr_bad = (merged[SpyLaneLsb+:SpyLaneWidth] > SpyLaneWidth'(InputLanes - 1)) ||
      (merged[SpyBeatLsb+:SpyBeatWidth] > SpyBeatWidth'(BeatsPerCrossing - 1));

  // Decide the error response
  assign error = !decode_q.mapped || spy_refused_q || (write_q && (decode_q.read_only ||
      (decode_q.banked && switch_pending_i) || (decode_q.run_locked && readout_enable_i) ||
      (decode_q.window && window_bad) || (decode_q.orbit_length && orbit_short) ||
      (decode_q.busy_levels && busy_bad) || (decode_q.spy_addr && spy_addr_bad)));

  // Step through the two wait states
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ApbIdle;
    end else begin
      unique case (state_q)
        ApbIdle:    state_q <= setup ? ApbAccess1 : ApbIdle;
        ApbAccess1: state_q <= ApbAccess2;
        ApbAccess2: state_q <= ApbAccess3;
        ApbAccess3: state_q <= ApbIdle;
      endcase
    end
  end

  // Capture the transfer
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      decode_q      <= '0;
      write_q       <= 1'b0;
      wdata_q       <= '0;
      strb_q        <= '0;
      bank_q        <= 1'b0;
      spy_refused_q <= 1'b0;
    end else if (setup) begin
      decode_q      <= decode;
      write_q       <= pwrite_i;
      wdata_q       <= pwdata_i;
      strb_q        <= pstrb_i;
      bank_q        <= decode.mirror ? active_bank_i : !active_bank_i;
      spy_refused_q <= spy_refused;
    end
  end

  // Sample the local register one cycle into the access
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      local_rdata_q <= '0;
    end else if (state_q == ApbAccess1) begin
      local_rdata_q <= local_rdata_i;
    end
  end

  // Take the counters, the timebase and the status at the end of the access instead. A strobe
  // reaches them two edges after the ports, and the read must hold every strobe up to its setup
  // edge. Partial writes merge with the early sample, because none of these registers keeps a
  // written value.
  assign late_read = (decode_q.select == LocalCounter) || (decode_q.select == LocalEventCount) ||
      (decode_q.select == LocalStatus) || (decode_q.select == LocalOrbitCount) ||
      (decode_q.select == LocalCrossing) || (decode_q.select == LocalBankSwitch);
  assign read_value = (decode_q.local_reg && late_read) ? local_rdata_i : old_value;

  // Answer in the third cycle of the access phase
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else if (state_q == ApbAccess2) begin
      pready_q  <= 1'b1;
      pslverr_q <= error;
      prdata_q  <= (write_q || error) ? '0 : read_value;
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end
  end

  // Issue the read in the first access cycle and the write in the third
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_valid_q   <= 1'b0;
      cfg_write_q   <= 1'b0;
      cfg_addr_q    <= '0;
      cfg_wdata_q   <= '0;
      cfg_bank_q    <= 1'b0;
      local_write_q <= 1'b0;
      local_wdata_q <= '0;
    end else begin
      cfg_valid_q   <= 1'b0;
      cfg_write_q   <= 1'b0;
      local_write_q <= 1'b0;
      if (setup) begin
        cfg_valid_q <= fetch;
        cfg_addr_q  <= decode.bus_addr;
        cfg_wdata_q <= '0;
        cfg_bank_q  <= decode.mirror ? active_bank_i : !active_bank_i;
      end else if (state_q == ApbAccess2 && write_q && !error) begin
        cfg_valid_q   <= !decode_q.local_reg;
        cfg_write_q   <= !decode_q.local_reg;
        cfg_addr_q    <= decode_q.bus_addr;
        cfg_wdata_q   <= merged;
        cfg_bank_q    <= bank_q;
        local_write_q <= decode_q.local_reg;
        local_wdata_q <= merged;
      end
    end
  end

  assign prdata_o = prdata_q;
  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign cfg_valid_o = cfg_valid_q;
  assign cfg_write_o = cfg_write_q;
  assign cfg_addr_o = cfg_addr_q;
  assign cfg_wdata_o = cfg_wdata_q;
  assign cfg_bank_o = cfg_bank_q;
  assign local_select_o = decode_q.select;
  assign local_counter_o = decode_q.counter_index;
  assign local_write_o = local_write_q;
  assign local_wdata_o = local_wdata_q;

endmodule
