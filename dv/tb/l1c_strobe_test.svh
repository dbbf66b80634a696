// APB transfers next to fast-command strobes

class l1c_strobe_case;
  string name;
  int addr;
  bit clear;
  bit at_setup;
  int offset;
  longint g;
  longint strobe;
  l1c_apb_txn txn;
  l1c_apb_txn check;

  function new(string name, int addr, bit clear, bit at_setup, int offset, longint g,
               longint strobe);
    this.name = name;
    this.addr = addr;
    this.clear = clear;
    this.at_setup = at_setup;
    this.offset = offset;
    this.g = g;
    this.strobe = strobe;
  endfunction

  static function string signed_text(longint value);
    return value > 0 ? $sformatf("+%0d", value) : $sformatf("%0d", value);
  endfunction

  function string placement();
    if (clear) return {"clear ending at ", signed_text(offset)};
    if (at_setup) return {"read set up at ", signed_text(offset)};
    return {"read ending at ", signed_text(offset)};
  endfunction
endclass

class l1c_strobe_test;
  // Crossings between two cases, enough for a phase error to clear again
  localparam int CaseSpacing = 12;

  // Setup edges of the swept timebase reads, before and after the strobe
  localparam int SweepReach = 4;

  l1c_apb_driver apb;
  l1c_fc_source fc;
  l1c_tower_store store;

  bit active = 0;
  bit finished = 0;
  int errors = 0;
  string case_name = "";
  bit timebase_cover = 0;
  bit sweep_cover = 0;
  int timebase_hits = 0;
  int sweep_hits = 0;
  longint g_next;
  longint last_edge = 0;

  // Transfers pushed at a fixed edge
  longint plan_at[$];
  l1c_apb_txn plan_txn[$];
  l1c_strobe_case cases[$];

  function new(l1c_apb_driver apb);
    this.apb = apb;
    void'($value$plusargs("STROBE_CASE=%s", case_name));
  endfunction

  // Registers that the model predicts as read data rather than as counters
  static function bit is_register(int addr);
    return addr == 'h0044 || addr == 'h0040 || addr == 'h0048 || addr == 'h000C;
  endfunction

  function void fail(longint e, string text);
    errors++;
    $display("[strobe] ERROR edge %0d: %s", e, text);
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

  // Next case crossing that carries a regular BC0
  function longint next_zero_crossing();
    longint g;
    g = g_next;
    while (store.crossing_of(g) != 0) g++;
    g_next = g + CaseSpacing;
    return g;
  endfunction

  // Next case crossing, two crossings clear of every regular BC0
  function longint next_crossing();
    longint g;
    g = g_next;
    while (store.crossing_of(
        g - 2
    ) == 0 || store.crossing_of(
        g - 1
    ) == 0 || store.crossing_of(
        g
    ) == 0 || store.crossing_of(
        g + 1
    ) == 0 || store.crossing_of(
        g + 2
    ) == 0)
    g++;
    g_next = g + CaseSpacing;
    return g;
  endfunction

  // Mark the strobe of crossing g with the event that counts, and return its edge
  function longint place_strobe(longint g, string kind);
    case (kind)
      "accept": fc.extra[g] = 4'b0010;
      "single": fc.errors[g] = 1;
      "double": fc.errors[g] = 2;
      "bc0": fc.extra[g] = 4'b0001;
      "plain", "zero": ;
      "phase": begin
        fc.off_phase[strobe_edge(g)+5] = 4'b0000;
        return strobe_edge(g) + 5;
      end
      default: $fatal(1, "[strobe] unknown strobe kind %s", kind);
    endcase
    return strobe_edge(g);
  endfunction

  // One transfer placed against one counting strobe
  function void add_case(string name, int addr, string kind, bit clear, bit at_setup, int offset);
    l1c_strobe_case entry;
    longint g;
    longint strobe;
    longint at;
    g = kind == "zero" ? next_zero_crossing() : next_crossing();
    strobe = place_strobe(g, kind);
    entry = new(name, addr, clear, at_setup, offset, g, strobe);

    // A transfer pushed at edge p is set up at p + 1 and ends at p + 4
    at = at_setup ? strobe + offset - 1 : strobe + offset - 4;
    entry.txn = new(clear, addr, 0, $sformatf("%s %s", name, entry.placement()));
    plan_push(at, entry.txn);
    if (clear) begin
      entry.check = new(0, addr, 0, $sformatf("%s after the clear", name));
      plan_push(at + 4, entry.check);
    end else begin
      entry.check = entry.txn;
    end
    entry.check.check_counter = !is_register(addr);
    cases.push_back(entry);
  endfunction

  // Reads ending and set up one edge before, on and after the strobe, and clears ending there
  function void add_counter(string name, int addr, string kind, bit clears);
    for (int d = -1; d <= 1; d++) add_case(name, addr, kind, 0, 0, d);
    for (int d = -1; d <= 1; d++) add_case(name, addr, kind, 0, 1, d);
    if (clears) for (int d = -1; d <= 1; d++) add_case(name, addr, kind, 1, 0, d);
  endfunction

  function void control_write(int data, string origin);
    l1c_apb_txn txn;
    longint g;
    g   = next_crossing();
    txn = new(1, 'h0008, data, origin);
    plan_push(strobe_edge(g) + 3, txn);
  endfunction

  // Reads set up one edge before, on and after a strobe that changes the register, or from four
  // edges before to four after it
  function void add_register(string name, int addr, string kind, int reach = 1);
    for (int d = -reach; d <= reach; d++) add_case(name, addr, kind, 0, 1, d);
  endfunction

  function void plan(l1c_fc_source fc, l1c_tower_store store, longint g_start);
    int reach;
    this.fc = fc;
    this.store = store;
    if (!active) return;
    g_next = g_start;

    // The local timebase and the phase error flag
    if (case_name == "timebase" || case_name == "timebase_sweep") begin
      reach = case_name == "timebase" ? 1 : SweepReach;
      add_register("CROSSING", 'h0048, "plain", reach);
      add_register("ORBIT_COUNT", 'h0040, "zero", reach);
      add_register("STATUS", 'h000C, "phase", reach);
      add_register("CROSSING", 'h0048, "zero", reach);
      $display("[strobe] %0d timebase cases from crossing index %0d to %0d", cases.size(), g_start,
               g_next);
      return;
    end

    // Accepts taken, then refused with readout disabled
    add_counter("CNT_L1A", 'h0060, "accept", 1);
    add_counter("EVENT_COUNT", 'h0044, "accept", 0);
    g_next += 6 * CaseSpacing;
    control_write(0, "readout off");
    add_counter("CNT_REFUSED", 'h006C, "accept", 1);
    control_write(1, "readout on");

    // Decoder errors
    add_counter("CNT_FC_SINGLE", 'h0070, "single", 1);
    add_counter("CNT_FC_DOUBLE", 'h0074, "double", 1);
    add_counter("CNT_FC_PHASE", 'h0078, "phase", 1);

    // Stray BC0 last, because each one also makes the next regular BC0 count
    add_counter("CNT_BC0", 'h007C, "bc0", 1);
    $display("[strobe] %0d cases from crossing index %0d to %0d", cases.size(), g_start, g_next);
  endfunction

  // Push the transfers due at edge e and keep random accepts off
  function void step(longint e);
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
    if (plan_at.size() == 0 && e > last_edge + 20 && apb.idle()) begin
      finished = 1;
      evaluate();
    end
  endfunction

  // Every transfer hit its edge, and each set of clears straddles the count
  function void evaluate();
    int first_value[string];
    foreach (cases[i]) begin
      l1c_strobe_case entry;
      longint hit;
      int value;
      entry = cases[i];
      hit   = entry.at_setup ? entry.txn.setup_edge : entry.txn.done_edge;
      if (hit - entry.strobe != entry.offset)
        fail(hit, $sformatf(
             "%s landed at %s from the strobe at edge %0d",
             entry.txn.origin,
             l1c_strobe_case::signed_text(
                 hit - entry.strobe
             ),
             entry.strobe
             ));
      value = is_register(entry.addr) ? entry.check.model_data : entry.check.model_counter;
      $display(
          "[strobe] %-13s %-22s strobe at edge %0d (index %0d, crossing %0d): reads %0d, model %0d%s",
          entry.name, entry.placement(), entry.strobe, entry.g, store.crossing_of(entry.g),
          entry.check.rdata, value, entry.check.rdata == value ? "" : ", differs");
    end
    // A register read set up at the strobe shows the change, one set up the edge before does not
    foreach (cases[i]) begin
      l1c_strobe_case entry;
      l1c_strobe_case earlier;
      entry = cases[i];
      if (!is_register(entry.addr) || !entry.at_setup || entry.offset != 0 || i == 0) continue;
      earlier = cases[i-1];
      if (earlier.check.model_data == entry.check.model_data)
        fail(-1, $sformatf(
             "%s: the model shows no change at the strobe of edge %0d", entry.name, entry.strobe));
      else if (entry.check.rdata == entry.check.model_data && !entry.check.slverr) begin
        timebase_hits++;
        timebase_cover = 1;
      end
    end
    if (case_name == "timebase_sweep") evaluate_sweep();
    foreach (cases[i]) begin
      l1c_strobe_case entry;
      int value;
      entry = cases[i];
      if (!entry.clear || entry.offset == 1) continue;
      value = entry.check.model_counter;
      if (entry.offset == -1) first_value[entry.name] = value;
      else if (!first_value.exists(entry.name) || first_value[entry.name] == value)
        fail(-1, $sformatf("clears of %s at -1 and 0 do not straddle the count", entry.name));
    end
  endfunction

  // Every read of each register's sweep equals the model, which the testbench's decoder follows
  // strobe by strobe
  function void evaluate_sweep();
    int span;
    span = 2 * SweepReach + 1;
    for (int first = 0; first + span <= cases.size(); first += span) begin
      bit matched;
      string verdict;
      matched = 1;
      for (int i = first; i < first + span; i++)
      if (cases[i].check.rdata != cases[i].check.model_data || cases[i].check.slverr) matched = 0;
      verdict = "a read differs from the model";
      if (matched) verdict = "every read equals the model";
      $display("[strobe] %s set up from %0d to %0d edges of a strobe: %s", cases[first].name,
               -SweepReach, SweepReach, verdict);
      if (matched) begin
        sweep_hits++;
        sweep_cover = 1;
      end
    end
  endfunction

  function void summary();
    if (!active) return;
    $display("[strobe] %0d cases, %0d errors", cases.size(), errors);
    if (case_name == "timebase" || case_name == "timebase_sweep") begin
      $display("[strobe] %0d timebase reads at a strobe show its change as the model does",
               timebase_hits);
      if (timebase_hits != 4) fail(-1, "not every timebase read at a strobe matched the model");
    end
    if (case_name == "timebase_sweep") begin
      $display("[strobe] %0d of 4 timebase sweeps equal the model at every setup edge", sweep_hits);
      if (sweep_hits != 4) fail(-1, "not every timebase sweep matched the model");
    end
    if (!finished) fail(-1, "the cases did not finish");
  endfunction
endclass
