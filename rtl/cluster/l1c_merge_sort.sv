// e/γ and τ merge sorter

module l1c_merge_sort
  import l1c_pkg::*;
  import l1c_merge_pkg::*;
#(
    parameter int unsigned Slots = ClusterSlots,
    parameter int unsigned Kept  = ObjectsPerClass
) (
    input logic               clk_i,
    input logic               rst_ni,
          l1c_cluster_if.sort cand,
          l1c_rho_if.sink     rho,
          l1c_obj_if.source   objects
);

  // Cycles from beat 9 on the cand bus to objects.valid
  localparam int unsigned Latency = 14;

  localparam int unsigned PresortLatency = 2;
  localparam int unsigned DoneCycle = PresortLatency + 1;
  localparam int unsigned ReadCycle = Latency - 1;
  localparam int unsigned ReadWait = ReadCycle - DoneCycle;
  localparam int unsigned RhoStoreBits = 2;
  localparam int unsigned WeightedWidth = RhoWidth + 4;
  localparam int unsigned IsoRawShift = RhoFraction - CalFraction;
  localparam int unsigned IsoThrShift = RhoFraction;
  localparam int unsigned MarginWidth = IsoRawWidth + IsoRawShift + 1;
  localparam int unsigned PositionWidth = CorePositionWidth;
  localparam beat_t FirstBeat = '0;
  localparam beat_t LastBeat = beat_t'(BeatsPerCrossing - 1);

  // The finished list is replaced one crossing after it is taken
  if (ReadWait > BeatsPerCrossing) begin : g_read_too_late
    $error("l1c_merge_sort: rho is read after the finished list is replaced");
  end

  // Finished entry with its isolation margin, 4 x iso_raw less the threshold
  typedef struct packed {
    logic                     valid;
    logic [EtWidth-1:0]       et;
    logic [PositionWidth-1:0] phi;
    logic [PositionWidth-1:0] eta;
    logic                     sat;
    logic                     shape;
    logic [MarginWidth-1:0]   margin;
  } final_entry_t;

  // Presorted beat
  logic sorted_valid;
  beat_t sorted_beat;
  serial_t sorted_serial;
  logic [IsoThrWidth-1:0] sorted_iso_thr;
  cluster_cand_t [Kept-1:0] sorted;

  // Held list and merge
  logic restart;
  cluster_cand_t [Kept-1:0] held_in;
  logic [Kept-1:0][Kept-1:0] overtakes;
  cluster_cand_t [Kept-1:0] merged;
  cluster_cand_t [Kept-1:0] held_q;
  logic open_q;
  logic done_q;
  serial_t done_serial_q;
  logic [IsoThrWidth-1:0] done_iso_thr_q;

  // Finished list waiting for rho
  final_entry_t [Kept-1:0] final_q;
  serial_t final_serial_q;
  logic [ReadWait-1:0] wait_q;
  logic [CoreColumns-1:0][WeightedWidth-1:0] rho_weighted;
  logic rho_read;

  // Output
  logic [Kept-1:0][WeightedWidth-1:0] weighted;
  logic [Kept-1:0] isolated;
  object_t [ObjectsPerClass-1:0] obj_q;
  logic out_valid_q;
  serial_t out_serial_q;

  // Sort each beat's candidates
  l1c_presort #(
      .Slots(Slots),
      .Kept (Kept)
  ) u_presort (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (cand.tag.valid),
      .beat_i   (cand.tag.beat),
      .serial_i (cand.tag.serial),
      .iso_thr_i(cand.iso_thr),
      .cand_i   (cand.cand[Slots-1:0]),
      .valid_o  (sorted_valid),
      .beat_o   (sorted_beat),
      .serial_o (sorted_serial),
      .iso_thr_o(sorted_iso_thr),
      .cand_o   (sorted)
  );

  // Empty the held list on the first beat
  assign restart = sorted_valid && sorted_beat == FirstBeat;
  assign held_in = restart ? '0 : held_q;

  // Compare every new entry with every held one, held wins a tie
  always_comb begin
    for (int held = 0; held < Kept; held++) begin
      for (int fresh = 0; fresh < Kept; fresh++) begin
        overtakes[held][fresh] = cand_key(sorted[fresh]) > cand_key(held_in[held]);
      end
    end
  end

  // Place each entry at its rank, the lowest Kept ranks stay. Both lists are sorted, so the
  // compares of one entry against the other list are a run of ones then zeros, and the entry
  // lands where its run ends.
  always_comb begin
    int skipped;
    merged = '0;
    for (int place = 0; place < Kept; place++) begin
      for (int held = 0; held <= place; held++) begin
        skipped = place - held;
        if ((skipped == 0 || overtakes[held][skipped-1]) && !overtakes[held][skipped]) begin
          merged[place] |= held_in[held];
        end
      end
      for (int fresh = 0; fresh <= place; fresh++) begin
        skipped = place - fresh;
        if ((skipped == 0 || !overtakes[skipped-1][fresh]) && overtakes[skipped][fresh]) begin
          merged[place] |= sorted[fresh];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    held_q <= merged;
  end

  // Track the crossing through the merge. Only a crossing whose first beat came after reset is
  // sent, because the held list itself is not reset.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      if (restart) begin
        open_q <= 1'b1;
      end
      done_q <= sorted_valid && sorted_beat == LastBeat && open_q;
    end
  end

  always_ff @(posedge clk_i) begin
    done_serial_q  <= sorted_serial;
    done_iso_thr_q <= sorted_iso_thr;
  end

  // Keep the finished list while rho comes in
  always_ff @(posedge clk_i) begin
    if (done_q) begin
      for (int place = 0; place < Kept; place++) begin
        final_q[place].valid <= held_q[place].valid;
        final_q[place].et <= held_q[place].et;
        final_q[place].phi <= held_q[place].phi;
        final_q[place].eta <= held_q[place].eta;
        final_q[place].sat <= held_q[place].sat;
        final_q[place].shape <= held_q[place].shape;
        final_q[place].margin <= (MarginWidth'(held_q[place].iso_raw) << IsoRawShift) -
            (MarginWidth'(done_iso_thr_q) << IsoThrShift);
      end
      final_serial_q <= done_serial_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= {wait_q[ReadWait-2:0], done_q};
    end
  end

  // Weighted rho of every core column, by serial
  l1c_iso_store #(
      .IndexBits(RhoStoreBits)
  ) u_iso_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rho          (rho),
      .read_i       (rho_read),
      .read_serial_i(final_serial_q),
      .weighted_o   (rho_weighted)
  );

  // Read rho in the last cycle the finished list is held. Rho of the crossing may then arrive up
  // to 11 cycles after beat 9, because the store takes two cycles to weight and write it.
  assign rho_read = wait_q[ReadWait-1];

  // Flag isolation, a negative margin is always isolated
  always_comb begin
    for (int place = 0; place < Kept; place++) begin
      weighted[place] = '0;
      if (32'(final_q[place].eta) < CoreColumns) begin
        weighted[place] = rho_weighted[final_q[place].eta];
      end
      isolated[place] = final_q[place].margin[MarginWidth-1] ||
          final_q[place].margin[MarginWidth-2:0] <= (MarginWidth - 1)'(weighted[place]);
    end
  end

  // Form the object words
  always_ff @(posedge clk_i) begin
    if (rho_read) begin
      obj_q <= '0;
      for (int place = 0; place < Kept; place++) begin
        if (final_q[place].valid) begin
          obj_q[place].et <= final_q[place].et;
          obj_q[place].eta <= final_q[place].eta;
          obj_q[place].phi <= final_q[place].phi;
          obj_q[place].quality[QualitySaturated] <= final_q[place].sat;
          obj_q[place].quality[QualityShape] <= final_q[place].shape;
          obj_q[place].quality[QualityIsolated] <= isolated[place];
        end
      end
      out_serial_q <= final_serial_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= rho_read;
    end
  end

  assign objects.valid = out_valid_q;
  assign objects.serial = out_serial_q;
  assign objects.obj = obj_q;

endmodule
