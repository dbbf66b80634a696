// Register access rules under traffic

class l1c_reg_step;
  l1c_apb_txn txn;
  bit fail_intended;

  function new(l1c_apb_txn txn, bit fail_intended);
    this.txn = txn;
    this.fail_intended = fail_intended;
  endfunction
endclass

class l1c_reg_test;
  l1c_apb_driver apb;
  l1c_fc_source fc;

  bit active = 0;
  bit finished = 0;
  int errors = 0;
  longint g_start;
  int orbit;
  l1c_reg_step steps[$];

  function new(l1c_apb_driver apb);
    this.apb = apb;
  endfunction

  function void write(int addr, int data, int strb, bit fail_intended, string origin);
    l1c_apb_txn  txn;
    l1c_reg_step entry;
    txn = new(1, addr, data, origin);
    txn.strb = strb;
    entry = new(txn, fail_intended);
    steps.push_back(entry);
    apb.push(txn);
  endfunction

  function void read(int addr, bit fail_intended, string origin);
    l1c_apb_txn  txn;
    l1c_reg_step entry;
    txn = new(0, addr, 0, origin);
    if (addr >= 'h0060 && addr < 'h0084) txn.check_counter = 1;
    entry = new(txn, fail_intended);
    steps.push_back(entry);
    apb.push(txn);
  endfunction

  function void plan(l1c_fc_source fc, longint g_start, int orbit);
    this.fc = fc;
    this.g_start = g_start;
    this.orbit = orbit;
    if (active)
      $display(
          "[regs] register cases from crossing index %0d, accepts held from index %0d",
          g_start,
          g_start - 60
      );
  endfunction

  // Settings locked while readout runs
  function void locked_writes();
    write('h0010, 'h3, 'hF, 1, "REGION while enabled");
    write('h0014, 200, 'hF, 1, "ORBIT_LENGTH while enabled");
    write('h0028, 100, 'hF, 1, "L1A_LATENCY while enabled");
    write('h002C, 'h13, 'hF, 1, "WINDOW while enabled");
    write('h0030, 'h1020, 'hF, 1, "BUSY_LEVELS while enabled");
    read('h0028, 0, "L1A_LATENCY kept");
    read('h0030, 0, "BUSY_LEVELS kept");
  endfunction

  // Range checks and byte strobes with readout disabled
  function void range_writes();
    write('h002C, 'h33, 'hF, 1, "WINDOW pre equal to length");
    write('h002C, 'h06, 'hF, 1, "WINDOW length 6");
    write('h002C, 'h40, 'hF, 1, "WINDOW length 0");
    write('h002C, 'h45, 'hF, 0, "WINDOW length 5 pre 4");
    read('h002C, 0, "WINDOW length 5 pre 4");
    write('h002C, 'h30, 'h1, 1, "WINDOW low byte to length 0");
    write('h002C, 'h01, 'hF, 0, "WINDOW length 1 pre 0");
    read('h002C, 0, "WINDOW length 1 pre 0");
    write('h002C, 'h25, 'hF, 0, "WINDOW restored");
    write('h0014, 15, 'hF, 1, "ORBIT_LENGTH 15");
    write('h0014, 'hFFFF_0A1F, 'h1, 0, "ORBIT_LENGTH low byte only");
    read('h0014, 0, "ORBIT_LENGTH low byte only");
    write('h0014, 16, 'hF, 0, "ORBIT_LENGTH 16");
    read('h0014, 0, "ORBIT_LENGTH 16");
    write('h0014, orbit, 'hF, 0, "ORBIT_LENGTH restored");
    write('h0030, 'h0021, 'hF, 1, "BUSY_LEVELS high 33");
    write('h0030, 'h2020, 'hF, 1, "BUSY_LEVELS low equal to high");
    write('h0030, 'h0000, 'hF, 1, "BUSY_LEVELS high 0");
    write('h0030, 'h1F20, 'hF, 0, "BUSY_LEVELS high 32 low 31");
    read('h0030, 0, "BUSY_LEVELS high 32 low 31");
    write('h0030, 'h2100, 'h2, 1, "BUSY_LEVELS low byte 33 only");
    write('h0030, 'h0001, 'hF, 0, "BUSY_LEVELS high 1 low 0");
    read('h0030, 0, "BUSY_LEVELS high 1 low 0");
    write('h0030, 'h1820, 'hF, 0, "BUSY_LEVELS restored");
    write('h0028, 'h1FF, 'hF, 0, "L1A_LATENCY 511");
    read('h0028, 0, "L1A_LATENCY 511");
    write('h0028, 'hFFFF_FF80, 'h1, 0, "L1A_LATENCY low byte to 0x180");
    read('h0028, 0, "L1A_LATENCY low byte to 0x180");
    write('h0028, 128, 'hF, 0, "L1A_LATENCY restored");
    write('h0010, 'h0, 'hF, 0, "REGION unchanged while disabled");
  endfunction

  // Byte strobes on settings that readout does not lock, and on the shadow bank
  function void strobe_writes();
    write('h0020, 'h00FF_0000, 'h4, 0, "LOCK_CONFIG timeout low byte");
    read('h0020, 0, "LOCK_CONFIG timeout low byte");
    write('h0020, 'h0100_0304, 'hF, 0, "LOCK_CONFIG restored");
    write('h0024, 'h0, 'hF, 0, "FC_CONFIG relearn 0");
    read('h0024, 0, "FC_CONFIG relearn 0");
    write('h0024, 'hFFFF_FF08, 'h0, 0, "FC_CONFIG without strobes");
    read('h0024, 0, "FC_CONFIG without strobes");
    write('h0024, 'h8, 'hF, 0, "FC_CONFIG restored");
    write('h1110, 'h0000_0300, 'h2, 0, "JET_SCALE[4] upper byte");
    read('h1110, 0, "JET_SCALE[4] shadow");
    read('h3110, 0, "JET_SCALE[4] active");
    write('h1110, 'hFFFF_FFFF, 'h0, 0, "JET_SCALE[4] without strobes");
    read('h1110, 0, "JET_SCALE[4] shadow");
    write('h1110, 256, 'hF, 0, "JET_SCALE[4] restored");
    write('h123C, 'hA5A5_A5A5, 'h9, 0, "CAL_ECAL[3][3] bytes 0 and 3");
    read('h123C, 0, "CAL_ECAL[3][3] shadow");
    read('h323C, 0, "CAL_ECAL[3][3] active");
    write('h123C, 'h00C0_8040, 'hF, 0, "CAL_ECAL[3][3] restored");
    write('h1030, 'h8000_0011, 'h9, 0, "REJECT_ECAL bytes 0 and 3");
    read('h1030, 0, "REJECT_ECAL shadow");
    read('h3030, 0, "REJECT_ECAL active");
    write('h1030, 0, 'hF, 0, "REJECT_ECAL restored");
    write('h1034, 'hFFFF_FFFF, 'h4, 0, "REJECT_HCAL byte 2");
    read('h1034, 0, "REJECT_HCAL shadow");
    write('h1034, 0, 'hF, 0, "REJECT_HCAL restored");
    write('h1038, 'hABCD_1234, 'hF, 0, "REJECT_CEILING with bits 31:16");
    read('h1038, 0, "REJECT_CEILING shadow");
    read('h3038, 0, "REJECT_CEILING active");
    write('h1038, 'h0000_5600, 'h2, 0, "REJECT_CEILING HCAL byte");
    read('h1038, 0, "REJECT_CEILING HCAL byte");
    write('h1038, 'hFFFF, 'hF, 0, "REJECT_CEILING restored");
  endfunction

  // Holes in the register map and read-only registers
  function void map_accesses();
    read('h0034, 1, "hole after BUSY_LEVELS");
    read('h0054, 1, "hole after LANE_ALIGNED");
    read('h0084, 1, "hole after CNT_ALIGNMENT");
    read('h103C, 1, "hole after REJECT_CEILING");
    read('h1170, 1, "hole after JET_SCALE[27]");
    read('h1600, 1, "hole after CAL_HCAL");
    read('h3600, 1, "hole after the active-bank mirror");
    read('h303C, 1, "mirror of the hole after REJECT_CEILING");
    write('h0044, 1, 'hF, 1, "EVENT_COUNT is read-only");
    write('h0050, 1, 'hF, 1, "LANE_ALIGNED is read-only");
    write('h3110, 300, 'hF, 1, "active-bank mirror of JET_SCALE[4]");
    read('h0000, 0, "ID");
    read('h0004, 0, "VERSION");
    read('h0050, 0, "LANE_ALIGNED");
    read('h0044, 0, "EVENT_COUNT");
  endfunction

  // A second switch request while the first is pending has no effect and no error
  function void switch_requests();
    write('h0018, 1, 'hF, 0, "BANK_SWITCH request");
    write('h0018, 1, 'hF, 0, "BANK_SWITCH request while pending");
    read('h0018, 0, "BANK_SWITCH pending");
    write('h1000, 12, 'hF, 1, "JET_SEED_THR while the switch is pending");
  endfunction

  // Push each group at its crossing and keep random accepts off meanwhile
  function void crossing(longint g);
    if (!active || finished) return;
    if (g == g_start - 60) fc.l1a_enable = 0;
    if (g == g_start) begin
      $display("[regs] crossing index %0d: locked settings written with readout enabled", g);
      locked_writes();
    end
    if (g == g_start + 5) write('h0008, 0, 'hF, 0, "readout disabled");
    for (int i = 0; i < 4; i++) if (g == g_start + 12 + 2 * i) fc.extra[g+1] = 4'b0010;
    if (g == g_start + 25) begin
      $display("[regs] crossing index %0d: range checks, byte strobes and map holes", g);
      range_writes();
      strobe_writes();
      map_accesses();
      switch_requests();
    end
    if (g == g_start + 80) begin
      $display("[regs] crossing index %0d: refused accepts cleared with any data", g);
      write('h006C, 'hDEAD_BEEF, 'hF, 0, "CNT_REFUSED cleared by any data");
      read('h006C, 0, "CNT_REFUSED after the clear");
      read('h0060, 0, "CNT_L1A");
    end
    if (g == g_start + 85) write('h0008, 1, 'hF, 0, "readout enabled");
    if (g == g_start + 90) begin
      $display("[regs] crossing index %0d: locked settings written with readout enabled again", g);
      locked_writes();
    end
    if (g == g_start + 110 && apb.idle()) begin
      fc.l1a_enable = 1;
      finished = 1;
      evaluate();
    end
  endfunction

  // Each transfer ended with the outcome it was written for
  function void evaluate();
    int failed;
    failed = 0;
    foreach (steps[i]) begin
      l1c_apb_txn txn;
      txn = steps[i].txn;
      if (txn.done_edge == 0) begin
        errors++;
        $display("[regs] ERROR: %s never ended", txn.origin);
        continue;
      end
      failed += int'(txn.slverr);
      if (txn.slverr != steps[i].fail_intended) begin
        errors++;
        $display("[regs] ERROR edge %0d: %s ended with pslverr %0d, written for %0d",
                 txn.done_edge, txn.origin, txn.slverr, steps[i].fail_intended);
      end
    end
    $display("[regs] %0d register transfers, %0d with PSLVERR", steps.size(), failed);
  endfunction

  function void summary();
    if (!active) return;
    $display("[regs] %0d transfers, %0d errors", steps.size(), errors);
    if (!finished) begin
      errors++;
      $display("[regs] ERROR: the register cases did not finish");
    end
  endfunction
endclass
