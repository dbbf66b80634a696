// Merge sorter testbench

module tb_l1c_merge_sort;
  import l1c_pkg::*;

  // Cycles from beat 9 on the cand bus to objects.valid, and the most that X_n + 28 allows
  localparam int unsigned Latency = 14;
  localparam int unsigned LatestLatency = 15;

  // Arrival window of rho around the crossing's beat 9, in cycles
  localparam int RhoLateBound = 11;
  localparam int RhoEarlyBound = 28;
  localparam int RhoNominal = -5;

  localparam int unsigned MaxCycles = 40000;
  localparam int unsigned TailCycles = 60;
  localparam int unsigned ReportEvery = 250;
  localparam int unsigned CorePhi = CoreRows;
  localparam int unsigned CoreEta = CoreColumns;
  localparam int unsigned Positions = CorePhi * CoreEta;
  localparam int unsigned IsoRawMax = (1 << IsoRawWidth) - 1;
  localparam int unsigned RhoMax = (1 << RhoWidth) - 1;
  localparam beat_t LastBeat = beat_t'(BeatsPerCrossing - 1);

  typedef cluster_cand_t [ClusterSlots-1:0] beat_cands_t;
  typedef object_t [ObjectsPerClass-1:0] objects_t;
  typedef logic [Columns-1:0][RhoWidth-1:0] rho_row_t;

  typedef enum int {
    FillRandom,
    FillFull,
    FillSparse,
    FillEqual,
    FillEdges
  } fill_e;

  typedef enum int {
    RhoOnTime,
    RhoJitter,
    RhoLate,
    RhoEarly
  } rho_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned objects_checked = 0;
  int unsigned isolated_seen = 0;
  int unsigned not_isolated_seen = 0;
  int unsigned cycle_now = 0;

  // Plan of every cycle
  tag_t bus_tag[MaxCycles];
  logic [IsoThrWidth-1:0] bus_thr[MaxCycles];
  beat_cands_t bus_cand[MaxCycles];
  logic bus_rst_n[MaxCycles];
  int rho_plan[int];
  string phase_plan[int];
  int unsigned plan_cycles = 0;
  int unsigned last_release = 0;
  bit serial_restart = 1'b1;
  serial_t next_serial = '0;

  // Plan of every crossing
  int unsigned crossings = 0;
  int unsigned cross_start[$];
  serial_t cross_serial[$];
  rho_row_t cross_rho[$];
  logic [IsoThrWidth-1:0] cross_thr[$];
  objects_t cross_expected[$];
  bit cross_has_rho[$];
  int expected_at[int];
  int unsigned expected_total = 0;

  l1c_cluster_if cand_bus ();
  l1c_rho_if rho_bus ();
  l1c_obj_if objects_bus ();

  l1c_merge_sort dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .cand   (cand_bus.sort),
      .rho    (rho_bus.sink),
      .objects(objects_bus.source)
  );

  always #1 clk = ~clk;

  // Order by ET, then smaller phi, then smaller eta
  function automatic bit goes_before(cluster_cand_t first, cluster_cand_t second);
    if (first.et != second.et) return first.et > second.et;
    if (first.phi != second.phi) return first.phi < second.phi;
    return first.eta < second.eta;
  endfunction

  // Weighted rho around a core column, chip columns past the grid read as zero
  function automatic longint weighted_rho(rho_row_t rho, int eta);
    int weight[5] = '{5, 2, 2, 2, 5};
    longint sum = 0;
    int column;
    for (int offset = 0; offset < 5; offset++) begin
      column = eta + int'(CoreColumnFirst) + offset - 2;
      if (column >= 0 && column < int'(Columns)) begin
        sum += longint'(weight[offset]) * longint'(rho[column]);
      end
    end
    return sum;
  endfunction

  function automatic bit is_isolated(cluster_cand_t cand, rho_row_t rho,
                                     logic [IsoThrWidth-1:0] thr);
    longint energy;
    energy = 4 * longint'(cand.iso_raw) - weighted_rho(rho, int'(cand.eta));
    if (energy < 0) energy = 0;
    return energy <= longint'(thr) * 512;
  endfunction

  // Top twelve of a crossing, earlier beats and lower slots first on a full tie
  function automatic objects_t reference(int unsigned first_cycle, rho_row_t rho,
                                         logic [IsoThrWidth-1:0] thr);
    cluster_cand_t kept[$];
    cluster_cand_t cand;
    objects_t result;
    int place;
    for (int beat = 0; beat < int'(BeatsPerCrossing); beat++) begin
      for (int slot = 0; slot < int'(ClusterSlots); slot++) begin
        cand = bus_cand[first_cycle+beat][slot];
        if (!cand.valid || cand.et == '0) continue;
        place = kept.size();
        while (place > 0 && goes_before(cand, kept[place-1])) place--;
        if (place < int'(ObjectsPerClass)) begin
          kept.insert(place, cand);
          if (kept.size() > ObjectsPerClass) kept.pop_back();
        end
      end
    end
    result = '0;
    foreach (kept[index]) begin
      result[index].et = kept[index].et;
      result[index].eta = kept[index].eta;
      result[index].phi = kept[index].phi;
      result[index].quality[QualitySaturated] = kept[index].sat;
      result[index].quality[QualityShape] = kept[index].shape;
      result[index].quality[QualityIsolated] = is_isolated(kept[index], rho, thr);
    end
    return result;
  endfunction

  function automatic logic [EtWidth-1:0] draw_et(int style);
    case (style)
      0: return EtWidth'($urandom_range(1, 4));
      1: return EtWidth'($urandom_range(1, 64));
      2: return $urandom_range(0, 15) == 0 ? EtMax : EtWidth'($urandom_range(1, EtMax));
      default: return EtWidth'($urandom_range(200, 203));
    endcase
  endfunction

  function automatic rho_row_t draw_rho();
    rho_row_t rho;
    int style;
    style = $urandom_range(0, 19);
    for (int column = 0; column < int'(Columns); column++) begin
      if (style < 5) rho[column] = '0;
      else if (style < 12) rho[column] = RhoWidth'($urandom_range(0, 4095));
      else if (style < 17) rho[column] = RhoWidth'($urandom_range(0, RhoMax));
      else rho[column] = RhoWidth'(RhoMax);
    end
    return rho;
  endfunction

  // Isolation sum, often within a step of the threshold
  function automatic logic [IsoRawWidth-1:0] draw_iso(int eta, rho_row_t rho,
                                                      logic [IsoThrWidth-1:0] thr);
    longint edge_value;
    longint value;
    int pick;
    edge_value = (weighted_rho(rho, eta) + longint'(thr) * 512) / 4;
    pick = $urandom_range(0, 9);
    if (pick < 4) value = edge_value + longint'($urandom_range(0, 2)) - 1;
    else if (pick < 7) value = longint'($urandom_range(0, 32'(edge_value * 2 + 16)));
    else if (pick < 9) value = longint'($urandom_range(0, IsoRawMax));
    else value = 0;
    if (value < 0) value = 0;
    if (value > IsoRawMax) value = IsoRawMax;
    return IsoRawWidth'(value);
  endfunction

  // Shuffle the core positions so that no crossing repeats one
  function automatic void shuffle_positions(ref int pool[Positions]);
    int other;
    int held;
    for (int index = 0; index < int'(Positions); index++) pool[index] = index;
    for (int index = int'(Positions) - 1; index > 0; index--) begin
      other = $urandom_range(0, index);
      held = pool[index];
      pool[index] = pool[other];
      pool[other] = held;
    end
  endfunction

  // Find a free cycle for rho inside the window of the mode, then anywhere in the bounds
  function automatic int place_rho(int unsigned last_cycle, rho_e mode, int unsigned floor_cycle);
    int low;
    int high;
    int cycle;
    case (mode)
      RhoOnTime: begin
        low  = RhoNominal;
        high = RhoNominal;
      end
      RhoLate: begin
        low  = 1;
        high = RhoLateBound;
      end
      RhoEarly: begin
        low  = -RhoEarlyBound;
        high = -int'(BeatsPerCrossing);
      end
      default: begin
        low  = -RhoEarlyBound;
        high = RhoLateBound;
      end
    endcase

    // Try the edges of the window first, then random offsets
    if (mode == RhoLate && $urandom_range(0, 3) == 0) begin
      low = high;
    end else if (mode == RhoEarly && $urandom_range(0, 3) == 0) begin
      high = low;
    end
    for (int attempt = 0; attempt < 20; attempt++) begin
      cycle = int'(last_cycle) + low + int'($urandom_range(0, high - low));
      if (cycle >= int'(floor_cycle) && !rho_plan.exists(cycle)) return cycle;
    end

    // Scan the whole window
    for (int offset = -RhoEarlyBound; offset <= RhoLateBound; offset++) begin
      cycle = int'(last_cycle) + offset;
      if (cycle >= int'(floor_cycle) && !rho_plan.exists(cycle)) return cycle;
    end
    return -1;
  endfunction

  // Plan one crossing of ten beats from the next free cycle
  function automatic void plan_crossing(fill_e fill, rho_e rho_mode);
    int pool[Positions];
    int next_position = 0;
    int unsigned first_cycle;
    int et_style;
    int beat_density;
    int sparse_count;
    bit sparse_pick[BeatsPerCrossing*ClusterSlots];
    logic [63:0] noise;
    logic [EtWidth-1:0] equal_et;
    logic [IsoThrWidth-1:0] thr;
    rho_row_t rho;
    beat_cands_t beat_cands;
    tag_t tag;
    int rho_cycle;
    bit take;

    // Number serials from zero after a reset
    first_cycle = plan_cycles;
    if (serial_restart && first_cycle >= last_release) begin
      next_serial = '0;
      serial_restart = 1'b0;
    end
    // Draw the threshold, rho and the fill of the crossing
    shuffle_positions(pool);
    thr = $urandom_range(0, 7) == 0 ? IsoThrWidth'($urandom_range(0, 1) * 255) :
        IsoThrWidth'($urandom_range(0, 255));
    rho = draw_rho();
    et_style = $urandom_range(0, 3);
    equal_et = draw_et(2);
    sparse_count = $urandom_range(0, ObjectsPerClass - 1);
    for (int index = 0; index < int'(BeatsPerCrossing * ClusterSlots); index++) begin
      sparse_pick[index] = 1'b0;
    end
    for (int count = 0; count < sparse_count; count++) begin
      sparse_pick[$urandom_range(0, BeatsPerCrossing*ClusterSlots-1)] = 1'b1;
    end

    // Fill the ten beats
    for (int beat = 0; beat < int'(BeatsPerCrossing); beat++) begin
      beat_density = $urandom_range(0, 3);
      for (int slot = 0; slot < int'(ClusterSlots); slot++) begin
        noise = {$urandom(), $urandom()};
        beat_cands[slot] = noise[$bits(cluster_cand_t)-1:0];
        beat_cands[slot].valid = 1'b0;
        case (fill)
          FillFull: take = 1'b1;
          FillSparse: take = sparse_pick[beat*ClusterSlots+slot];
          FillEdges:
          take = (beat == 0 || beat == int'(LastBeat)) && $urandom_range(0, 3) < beat_density + 1;
          default: take = $urandom_range(0, 2) < beat_density;
        endcase
        if (take) begin
          beat_cands[slot].valid = 1'b1;
          beat_cands[slot].phi   = 5'(pool[next_position] / CoreEta);
          beat_cands[slot].eta   = 5'(pool[next_position] % CoreEta);
          next_position++;
          beat_cands[slot].et = fill == FillEqual ? equal_et : draw_et(et_style);
          if (fill == FillRandom && $urandom_range(0, 19) == 0) beat_cands[slot].et = '0;
          beat_cands[slot].sat = $urandom_range(0, 7) == 0;
          beat_cands[slot].shape = $urandom_range(0, 1);
          beat_cands[slot].iso_raw = draw_iso(int'(beat_cands[slot].eta), rho, thr);
        end
      end

      // Tag the beat
      tag = '0;
      tag.valid = 1'b1;
      tag.beat = beat_t'(beat);
      tag.crossing = crossing_t'(crossings % OrbitLengthDefault);
      tag.serial = next_serial;
      tag.bank = crossings[3];
      tag.first = crossings % OrbitLengthDefault == 0;
      tag.aligned = $urandom_range(0, 15) != 0;
      bus_tag[first_cycle+beat] = tag;
      bus_thr[first_cycle+beat] = thr;
      bus_cand[first_cycle+beat] = beat_cands;
    end

    // Send rho only for crossings that start after the last reset
    rho_cycle = -1;
    if (first_cycle >= last_release) begin
      rho_cycle = place_rho(first_cycle + BeatsPerCrossing - 1, rho_mode, last_release);
      if (rho_cycle < 0) begin
        $display("tb_l1c_merge_sort: no free cycle for rho of crossing %0d", crossings);
        errors++;
      end else begin
        rho_plan[rho_cycle] = int'(crossings);
      end
    end

    // Record the crossing
    cross_start.push_back(first_cycle);
    cross_serial.push_back(next_serial);
    cross_rho.push_back(rho);
    cross_thr.push_back(thr);
    cross_expected.push_back('0);
    cross_has_rho.push_back(rho_cycle >= 0);
    crossings++;
    next_serial++;
    plan_cycles += BeatsPerCrossing;
  endfunction

  // Plan idle cycles with garbage in the slots
  function automatic void plan_idle(int unsigned cycles);
    logic [63:0] noise;
    for (int unsigned cycle = plan_cycles; cycle < plan_cycles + cycles; cycle++) begin
      bus_tag[cycle] = '0;
      bus_tag[cycle].beat = beat_t'($urandom_range(0, 9));
      bus_thr[cycle] = $urandom();
      for (int slot = 0; slot < int'(ClusterSlots); slot++) begin
        noise = {$urandom(), $urandom()};
        bus_cand[cycle][slot] = noise[$bits(cluster_cand_t)-1:0];
      end
    end
    plan_cycles += cycles;
  endfunction

  // Hold reset low over cycles, dropping rho that would land during or after it
  function automatic void plan_reset(int unsigned first_low, int unsigned cycles);
    int drop[$];
    for (int unsigned cycle = first_low; cycle < first_low + cycles; cycle++) begin
      bus_rst_n[cycle] = 1'b0;
    end
    foreach (rho_plan[cycle]) begin
      if (cycle >= int'(first_low)) drop.push_back(cycle);
    end
    foreach (drop[index]) rho_plan.delete(drop[index]);
    last_release   = first_low + cycles;
    serial_restart = 1'b1;
  endfunction

  function automatic void plan_run(string label, int unsigned count, fill_e fill, rho_e rho_mode);
    phase_plan[int'(plan_cycles)] = $sformatf("%0d crossings, %s", count, label);
    for (int unsigned index = 0; index < count; index++) begin
      plan_crossing(fill, rho_mode);
    end
  endfunction

  // Expect a result for every crossing not cut by a reset
  function automatic void plan_expectations();
    int unsigned out_cycle;
    bit clean;
    for (int unsigned index = 0; index < crossings; index++) begin
      out_cycle = cross_start[index] + BeatsPerCrossing - 1 + Latency;
      clean = 1'b1;
      for (int unsigned cycle = cross_start[index]; cycle < out_cycle; cycle++) begin
        if (!bus_rst_n[cycle]) clean = 1'b0;
      end
      if (!clean) continue;
      if (!cross_has_rho[index]) begin
        $display("tb_l1c_merge_sort: crossing %0d is expected but has no rho", index);
        errors++;
        continue;
      end
      cross_expected[index] = reference(cross_start[index], cross_rho[index], cross_thr[index]);
      expected_at[int'(out_cycle)] = int'(index);
      expected_total++;
    end
  endfunction

  // Build the whole plan
  task automatic build_plan();
    for (int unsigned cycle = 0; cycle < MaxCycles; cycle++) begin
      bus_rst_n[cycle] = 1'b1;
      bus_tag[cycle]   = '0;
      bus_thr[cycle]   = '0;
      bus_cand[cycle]  = '0;
    end

    $display("tb_l1c_merge_sort: planning the stimulus");
    plan_reset(0, 5);
    plan_idle(3);
    plan_run("random fill, rho on time", 150, FillRandom, RhoOnTime);
    plan_run("28 candidates on every beat, rho anywhere in its window", 300, FillFull, RhoJitter);
    plan_run("fewer than twelve candidates", 150, FillSparse, RhoOnTime);
    plan_run("all ET equal", 100, FillEqual, RhoJitter);
    plan_run("candidates on the first and last beats only", 100, FillEdges, RhoOnTime);
    plan_run("rho after the last beat", 150, FillRandom, RhoLate);
    plan_run("rho before the first beat", 150, FillRandom, RhoEarly);
    plan_run("full beats, rho late", 50, FillFull, RhoLate);
    plan_run("full beats, rho early", 50, FillFull, RhoEarly);

    // Reset in mid-crossing while the bus keeps running
    plan_reset(plan_cycles - 6, 13);
    plan_run("after a reset in mid-crossing", 60, FillRandom, RhoJitter);

    // Reset with the first beat in the first cycle after it
    plan_idle(4);
    plan_reset(plan_cycles - 2, 7);
    plan_cycles = last_release;
    plan_run("first beat in the first cycle after reset", 60, FillFull, RhoJitter);

    // Long reset ending in the middle of a crossing, then a gap
    plan_reset(plan_cycles - 3, 24);
    plan_run("cut by a long reset", 3, FillRandom, RhoOnTime);
    plan_idle(7);
    plan_run("after an idle gap", 60, FillRandom, RhoEarly);
    plan_idle(TailCycles);

    if (plan_cycles > MaxCycles) begin
      $display("FAIL tb_l1c_merge_sort: plan of %0d cycles is too long", plan_cycles);
      $finish;
    end
    plan_expectations();
    $display("tb_l1c_merge_sort: %0d crossings over %0d cycles, %0d results expected", crossings,
             plan_cycles, expected_total);
  endtask

  // Drive the plan one cycle at a time
  initial begin
    if (Latency > LatestLatency) begin
      $display("tb_l1c_merge_sort: latency %0d is past the latest %0d", Latency, LatestLatency);
      errors++;
    end
    cand_bus.tag = '0;
    cand_bus.iso_thr = '0;
    cand_bus.cand = '0;
    rho_bus.valid = 1'b0;
    rho_bus.serial = '0;
    rho_bus.rho = '0;
    build_plan();

    for (int unsigned cycle = 0; cycle < plan_cycles; cycle++) begin
      @(posedge clk);
      cycle_now = cycle;
      rst_n <= bus_rst_n[cycle];
      cand_bus.tag <= bus_tag[cycle];
      cand_bus.iso_thr <= bus_thr[cycle];
      cand_bus.cand <= bus_cand[cycle];
      if (rho_plan.exists(int'(cycle))) begin
        rho_bus.valid  <= 1'b1;
        rho_bus.serial <= cross_serial[rho_plan[int'(cycle)]];
        rho_bus.rho    <= cross_rho[rho_plan[int'(cycle)]];
      end else begin
        rho_bus.valid  <= 1'b0;
        rho_bus.serial <= serial_t'($urandom());
        rho_bus.rho    <= draw_rho();
      end
      if (phase_plan.exists(int'(cycle))) begin
        $display("tb_l1c_merge_sort: cycle %0d %s", cycle, phase_plan[int'(cycle)]);
      end
      if (cycle > 0 && !bus_rst_n[cycle] && bus_rst_n[cycle-1]) begin
        $display("tb_l1c_merge_sort: cycle %0d reset starts", cycle);
      end
      if (cycle > 0 && bus_rst_n[cycle] && !bus_rst_n[cycle-1]) begin
        $display("tb_l1c_merge_sort: cycle %0d reset ends", cycle);
      end
    end
    @(posedge clk);
    @(negedge clk);

    if (checked != expected_total) begin
      $display("tb_l1c_merge_sort: checked %0d of %0d results", checked, expected_total);
      errors++;
    end
    if (isolated_seen == 0 || not_isolated_seen == 0) begin
      $display("tb_l1c_merge_sort: isolation not exercised both ways");
      errors++;
    end
    $display("tb_l1c_merge_sort: %0d results, %0d objects, %0d isolated, %0d not isolated",
             checked, objects_checked, isolated_seen, not_isolated_seen);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("tb_l1c_merge_sort: %0d errors", errors);
      $display("FAIL");
    end
    $finish;
  end

  // Compare every output pulse with the reference
  always @(negedge clk) begin
    int index;
    if (objects_bus.valid && !expected_at.exists(int'(cycle_now))) begin
      $display("tb_l1c_merge_sort: cycle %0d result for serial %0d that was not expected",
               cycle_now, objects_bus.serial);
      errors++;
    end else if (!objects_bus.valid && expected_at.exists(int'(cycle_now))) begin
      $display("tb_l1c_merge_sort: cycle %0d result for crossing %0d missing", cycle_now,
               expected_at[int'(cycle_now)]);
      errors++;
    end else if (objects_bus.valid) begin
      index = expected_at[int'(cycle_now)];
      if (objects_bus.serial != cross_serial[index]) begin
        $display("tb_l1c_merge_sort: cycle %0d serial %0d, expected %0d", cycle_now,
                 objects_bus.serial, cross_serial[index]);
        errors++;
      end
      for (int place = 0; place < int'(ObjectsPerClass); place++) begin
        if (objects_bus.obj[place] != cross_expected[index][place]) begin
          if (errors < 20) begin
            $display("tb_l1c_merge_sort: crossing %0d object %0d is %h, expected %h", index, place,
                     objects_bus.obj[place], cross_expected[index][place]);
          end
          errors++;
        end
        if (cross_expected[index][place].et != '0) begin
          objects_checked++;
          if (cross_expected[index][place].quality[QualityIsolated]) isolated_seen++;
          else not_isolated_seen++;
        end
      end
      checked++;
      if (checked % ReportEvery == 0) begin
        $display("tb_l1c_merge_sort: %0d results checked, %0d errors", checked, errors);
      end
    end
  end

endmodule
