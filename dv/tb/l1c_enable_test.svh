// Accepts next to CONTROL writes

class l1c_enable_case;
  bit enable;
  bit resync;
  int offset;
  longint g;
  longint strobe;
  l1c_apb_txn write;
  l1c_apb_txn count_read;
  l1c_apb_txn refused_read;
  l1c_apb_txn accepted_read;

  // The testbench's verdict at the strobe, and what the block showed
  bit judged = 0;
  bit taken = 0;
  bit [2:0] busy_after = '0;
  int errors_before = 0;
  bit done = 0;

  function new(bit enable, bit resync, int offset, longint g, longint strobe);
    this.enable = enable;
    this.resync = resync;
    this.offset = offset;
    this.g = g;
    this.strobe = strobe;
  endfunction

  // The write's pready_o edge
  function longint write_edge();
    return strobe - offset;
  endfunction

  function string place();
    string side;
    side = enable ? "enable" : "disable";
    if (resync) side = enable ? "resync" : "resync and disable";
    if (offset == 0) return $sformatf("%s at W, accept at W", side);
    return $sformatf(
        "%s at W, accept at W %s %0d", side, offset < 0 ? "-" : "+", offset < 0 ? -offset : offset
    );
  endfunction

  function string busy_text(bit [2:0] value);
    return $sformatf("%0d%0d%0d", value[0], value[1], value[2]);
  endfunction
endclass

class l1c_enable_test;
  localparam int Reach = 3;
  localparam int CaseSpacing = 12;
  localparam int ResyncSpacing = 2;

  l1c_apb_driver apb;
  l1c_fc_source fc;

  bit active = 0;
  bit resync = 0;
  bit finished = 0;
  int errors = 0;
  longint last_edge = 0;

  // Transfers pushed at a fixed edge, in edge order
  longint plan_at[$];
  l1c_apb_txn plan_txn[$];
  l1c_enable_case cases[$];
  l1c_apb_txn base_read;

  // Outcomes seen
  int taken_cases = 0;
  int refused_cases = 0;
  int matched = 0;

  // Input index after the last case
  longint g_end = -1;

  // Cover events for the next edge: bits 0 to 6 for a disable, 7 to 13 for an enable, 14 to 20
  // for a resync and 21 to 27 for a resync that disables, each from the accept at W - 3 to the
  // one at W + 3
  bit [27:0] cover_bits = '0;

  function new(l1c_apb_driver apb);
    this.apb = apb;
  endfunction

  function void fail(longint e, string text);
    errors++;
    if (errors <= 20) $display("[enable] ERROR edge %0d: %s", e, text);
  endfunction

  function longint strobe_edge(longint g);
    return fc.start_edge + fc.offset + 10 * g;
  endfunction

  function void plan_push(longint at, l1c_apb_txn txn);
    int i;
    i = plan_at.size();
    while (i > 0 && plan_at[i-1] > at) i--;
    plan_at.insert(i, at);
    plan_txn.insert(i, txn);
    if (at + 4 > last_edge) last_edge = at + 4;
  endfunction

  // One accept, with the write placed so that the accept's strobe is offset edges after its
  // pready_o. A transfer pushed at edge p is set up at p + 1 and ends at p + 4.
  function void add_case(bit enable, bit resync, int offset, longint g);
    l1c_enable_case entry;
    entry = new(enable, resync, offset, g, strobe_edge(g));
    fc.extra[g] = fc.extra.exists(g) ? fc.extra[g] | 4'b0010 : 4'b0010;
    entry.write = new(1, 'h0008, {resync, enable}, entry.place());
    plan_push(entry.write_edge() - 4, entry.write);
    entry.count_read = new(0, 'h0044, 0, {entry.place(), ", event number"});
    plan_push(entry.strobe + 10, entry.count_read);
    entry.refused_read = new(0, 'h006C, 0, {entry.place(), ", refusals"});
    entry.refused_read.check_counter = 1;
    plan_push(entry.strobe + 14, entry.refused_read);
    entry.accepted_read = new(0, 'h0060, 0, {entry.place(), ", accepts"});
    entry.accepted_read.check_counter = 1;
    plan_push(entry.strobe + 18, entry.accepted_read);
    cases.push_back(entry);
  endfunction

  // A disable, then an enable, at each offset from W - 3 to W + 3, so that each write changes
  // the bit. Resync writes come at the same offsets, one that keeps readout enabled and one that
  // disables it.
  function void plan(l1c_fc_source fc, longint g_start);
    longint g;
    l1c_apb_txn restore;
    this.fc = fc;
    if (!active) return;
    base_read = new(0, 'h0044, 0, "event number before the cases");
    plan_push(strobe_edge(g_start) - 60, base_read);
    g = g_start;
    for (int offset = -Reach; offset <= Reach; offset++) begin
      if (resync) begin
        // Start each resync mid-orbit, away from the crossing-zero window, and give it two orbits
        // to align again and drain
        while (fc.store.crossing_of(g) != fc.store.orbit / 2) g++;
        add_case(1, 1, offset, g);
        g += ResyncSpacing * fc.store.orbit;
        add_case(0, 1, offset, g);

        // Enable readout again once that resync has ended
        restore = new(1, 'h0008, 1, "readout enabled after a resync");
        plan_push(strobe_edge(g + fc.store.orbit) + 5, restore);
        g += ResyncSpacing * fc.store.orbit;
      end else begin
        add_case(0, 0, offset, g);
        add_case(1, 0, offset, g + CaseSpacing);
        g += 2 * CaseSpacing;
      end
    end
    g_end = g;
    $display("[enable] %0d cases from crossing index %0d to %0d", cases.size(), g_start, g);
  endfunction

  // An accept is judged by the bit as it stands after the edge after its strobe, and refused from
  // the start edge of a resync, which is the pready_o edge of a CONTROL.resync write. Readout is
  // enabled before every resync write.
  static function bit rule_takes(l1c_enable_case entry);
    bit was_enabled;
    bit enabled;
    was_enabled = entry.resync || !entry.enable;
    enabled = entry.offset >= -1 ? entry.enable : was_enabled;
    return enabled && !(entry.resync && entry.offset >= 0);
  endfunction

  // busy_o at W + 1 to W + 3 from a disabled readout and a resync alone
  static function bit [2:0] rule_busy(l1c_enable_case entry);
    if (entry.resync) return entry.enable ? 3'b100 : 3'b110;
    return entry.enable ? 3'b011 : 3'b110;
  endfunction

  static function int cover_index(l1c_enable_case entry);
    if (entry.resync && !entry.enable) return 7 * Reach + 3 + entry.offset;
    if (entry.resync) return 5 * Reach + 2 + entry.offset;
    if (entry.enable) return 3 * Reach + 1 + entry.offset;
    return Reach + entry.offset;
  endfunction

  static function string outcome(bit taken);
    if (taken) return "taken";
    return "refused";
  endfunction

  function void judge(longint e, l1c_enable_case entry, int previous, int errors_now);
    bit seen;
    bit [2:0] expected_busy;
    string verdict;
    entry.done = 1;
    seen = ((entry.count_read.rdata - previous) & 'hFF_FFFF) == 1;
    expected_busy = rule_busy(entry);
    if (entry.write.done_edge != entry.write_edge() || entry.write.slverr)
      fail(e, $sformatf(
           "%s: the write ended at edge %0d with pslverr %0d, planned for %0d",
           entry.place(),
           entry.write.done_edge,
           entry.write.slverr,
           entry.write_edge()
           ));
    if (!entry.judged) fail(e, $sformatf("%s: no strobe at edge %0d", entry.place(), entry.strobe));
    if (entry.taken != rule_takes(entry))
      fail(e, $sformatf(
           "%s: the testbench's verdict, %s, breaks the refusal rule",
           entry.place(),
           outcome(
               entry.taken
           )
           ));
    if (seen != entry.taken)
      fail(e, $sformatf(
           "%s (strobe at edge %0d, write at %0d): expected %s, seen %s",
           entry.place(),
           entry.strobe,
           entry.write_edge(),
           outcome(
               entry.taken
           ),
           outcome(
               seen
           )
           ));
    if (entry.busy_after != expected_busy)
      fail(e, $sformatf(
           "%s: busy_o %s at W + 1 to W + 3, expected %s",
           entry.place(),
           entry.busy_text(
               entry.busy_after
           ),
           entry.busy_text(
               expected_busy
           )
           ));
    if (entry.taken) taken_cases++;
    else refused_cases++;
    verdict = "differs from the model";
    if (seen == entry.taken) verdict = "with other errors";
    if (errors_now == entry.errors_before && seen == entry.taken) begin
      verdict = "as the model gives";
      matched++;
      cover_bits[cover_index(entry)] = 1;
    end
    $display(
        "[enable] %-40s strobe %0d, write %0d: expected %s, seen %s, busy_o %s at W + 1 to W + 3, %s",
        entry.place(), entry.strobe, entry.write_edge(), outcome(entry.taken), outcome(seen),
        entry.busy_text(entry.busy_after), verdict);
  endfunction

  // Push the transfers due at edge e, keep random accepts off, and follow each case. Call it after
  // the strobe, the APB transfers and the busy check of the edge.
  function void step(longint e, bit busy, bit got_l1a, int errors_now);
    int previous;
    if (!active || finished) return;
    fc.l1a_enable = 0;
    while (plan_at.size() > 0 && plan_at[0] <= e) begin
      if (plan_at[0] < e || !apb.idle())
        fail(e, $sformatf(
             "transfer %s planned for edge %0d could not be pushed", plan_txn[0].origin, plan_at[0]
             ));
      apb.push(plan_txn[0]);
      void'(plan_at.pop_front());
      void'(plan_txn.pop_front());
    end
    previous = base_read.rdata;
    foreach (cases[i]) begin
      l1c_enable_case entry;
      longint w;
      entry = cases[i];
      w = entry.write_edge();
      if (e == w - Reach - 1) entry.errors_before = errors_now;
      if (e == entry.strobe) begin
        entry.judged = 1;
        entry.taken  = got_l1a;
      end
      if (e > w && e <= w + 3) entry.busy_after[e-w-1] = busy;
      if (!entry.done && entry.accepted_read.done_edge > 0 && e > entry.accepted_read.done_edge)
        judge(e, entry, previous, errors_now);
      previous = entry.count_read.rdata;
    end
    if (plan_at.size() == 0 && e > last_edge + 20 && apb.idle()) finished = 1;
  endfunction

  function void summary();
    if (!active) return;
    foreach (cases[i]) if (!cases[i].done) fail(-1, $sformatf("%s never ended", cases[i].place()));
    $display(
        "[enable] %0d cases: %0d accepts taken, %0d refused, %0d as the model gives, %0d errors",
        cases.size(), taken_cases, refused_cases, matched, errors);
    if (!finished) fail(-1, "the cases did not finish");
  endfunction
endclass
