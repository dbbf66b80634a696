// Jet sorter

module l1c_jet_sort
  import l1c_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
          l1c_jet_cand_if.sort cand,
          l1c_obj_if.source    jets
);

  // The network is at least as wide as the object list, so a small grid pads it with empty entries
  localparam int unsigned NetworkInputs = (JetSlots > ObjectsPerClass) ? JetSlots : ObjectsPerClass;
  localparam int unsigned Phases = $clog2(NetworkInputs);
  localparam int unsigned Width = 1 << Phases;
  localparam int unsigned Levels = Phases * (Phases + 1) / 2;
  localparam int unsigned Stages = 8;

  typedef struct packed {
    sort_key_t key;
    logic      sat;
  } entry_t;

  // Block size and exchange distance of each network level
  function automatic int unsigned level_block(int unsigned level);
    int unsigned count;
    count = 0;
    for (int unsigned phase = 0; phase < Phases; phase++) begin
      for (int unsigned step = 0; step <= phase; step++) begin
        if (count == level) begin
          return 2 << phase;
        end
        count++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned level_span(int unsigned level);
    int unsigned count;
    count = 0;
    for (int unsigned phase = 0; phase < Phases; phase++) begin
      for (int unsigned step = 0; step <= phase; step++) begin
        if (count == level) begin
          return 1 << (phase - step);
        end
        count++;
      end
    end
    return 0;
  endfunction

  // Register after every second level back from the last two, then after the first levels
  // until the sorter takes Stages cycles on any grid. The last stage forms the object words.
  function automatic logic [Levels-1:0] make_register_after();
    logic [Levels-1:0] after;
    int unsigned count;
    after = '0;
    count = 0;
    for (int level = int'(Levels) - 3; level >= 0 && count < Stages - 1; level -= 2) begin
      after[level] = 1'b1;
      count++;
    end
    for (int level = 0; level < int'(Levels) && count < Stages - 1; level++) begin
      if (!after[level]) begin
        after[level] = 1'b1;
        count++;
      end
    end
    return after;
  endfunction

  localparam logic [Levels-1:0] RegisterAfter = make_register_after();

  if (Levels < Stages - 1) begin : g_stage_check
    $error("l1c_jet_sort: %0d network levels cannot fill %0d stages", Levels, Stages);
  end

  entry_t [Width-1:0] network_in;
  entry_t [Width-1:0] network_out;
  object_t [ObjectsPerClass-1:0] obj_q;
  logic [Stages-1:0] valid_q;
  serial_t [Stages-1:0] serial_q;

  // Key the slots and pad with empty entries
  always_comb begin
    for (int index = 0; index < Width; index++) begin
      network_in[index].key = object_key('0);
      network_in[index].sat = 1'b0;
    end
    for (int slot = 0; slot < JetSlots; slot++) begin
      network_in[slot].key = object_key(jet_object(cand.cand[slot]));
      network_in[slot].sat = cand.cand[slot].valid && cand.cand[slot].sat;
    end
  end

  // Bitonic network, descending
  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Block = level_block(level);
    localparam int unsigned Span = level_span(level);

    entry_t [Width-1:0] level_in;
    entry_t [Width-1:0] exchanged;
    entry_t [Width-1:0] level_out;

    if (level == 0) begin : g_first
      assign level_in = network_in;
    end else begin : g_next
      assign level_in = g_level[level-1].level_out;
    end

    for (genvar lower = 0; lower < Width; lower++) begin : g_pair
      if ((lower & Span) == 0) begin : g_exchange
        localparam int unsigned Upper = lower + Span;
        localparam bit Descending = (lower & Block) == 0;
        logic upper_greater;
        logic swap;

        assign upper_greater = level_in[Upper].key > level_in[lower].key;
        assign swap = Descending ? upper_greater : !upper_greater;
        assign exchanged[lower] = swap ? level_in[Upper] : level_in[lower];
        assign exchanged[Upper] = swap ? level_in[lower] : level_in[Upper];
      end
    end

    if (RegisterAfter[level]) begin : g_register
      always_ff @(posedge clk_i) begin
        level_out <= exchanged;
      end
    end else begin : g_pass
      assign level_out = exchanged;
    end
  end

  assign network_out = g_level[Levels-1].level_out;

  // Form the object words of the top twelve
  always_ff @(posedge clk_i) begin
    for (int index = 0; index < ObjectsPerClass; index++) begin
      obj_q[index] <= '0;
      if (network_out[index].key.valid) begin
        obj_q[index].et <= network_out[index].key.et;
        obj_q[index].phi <= ~network_out[index].key.phi_inv;
        obj_q[index].eta <= ~network_out[index].key.eta_inv;
        obj_q[index].quality[QualitySaturated] <= network_out[index].sat;
      end
    end
  end

  // Carry valid and serial alongside
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], cand.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    serial_q <= {serial_q[Stages-2:0], cand.serial};
  end

  assign jets.valid = valid_q[Stages-1];
  assign jets.serial = serial_q[Stages-1];
  assign jets.obj = obj_q;

endmodule
