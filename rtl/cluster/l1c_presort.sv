// Candidate presort

module l1c_presort
  import l1c_pkg::*;
  import l1c_merge_pkg::*;
#(
    parameter int unsigned Slots = ClusterSlots,
    parameter int unsigned Kept  = ObjectsPerClass
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    input  beat_t                           beat_i,
    input  serial_t                         serial_i,
    input  logic          [IsoThrWidth-1:0] iso_thr_i,
    input  cluster_cand_t [      Slots-1:0] cand_i,
    output logic                            valid_o,
    output beat_t                           beat_o,
    output serial_t                         serial_o,
    output logic          [IsoThrWidth-1:0] iso_thr_o,
    output cluster_cand_t [       Kept-1:0] cand_o
);

  localparam int unsigned Pairs = Slots * (Slots - 1) / 2;
  localparam int unsigned RankWidth = $clog2(Slots);

  // Position of the pair (first, second), first below second
  function automatic int unsigned pair_index(int unsigned first, int unsigned second);
    return first * Slots - first * (first + 1) / 2 + second - first - 1;
  endfunction

  // Add up a bit vector as a balanced tree
  function automatic logic [RankWidth-1:0] count_ones(logic [Slots-1:0] bits);
    logic [Slots-1:0][RankWidth-1:0] partial;
    for (int index = 0; index < Slots; index++) begin
      partial[index] = RankWidth'(bits[index]);
    end
    for (int span = 1; span < Slots; span *= 2) begin
      for (int index = 0; index + span < Slots; index += 2 * span) begin
        partial[index] = partial[index] + partial[index+span];
      end
    end
    return partial[0];
  endfunction

  cluster_cand_t [Slots-1:0] entry;
  logic [Pairs-1:0] ahead;
  cluster_cand_t [Slots-1:0] entry_q;
  logic [Pairs-1:0] ahead_q;
  logic compare_valid_q;
  beat_t compare_beat_q;
  serial_t compare_serial_q;
  logic [IsoThrWidth-1:0] compare_iso_thr_q;

  logic [Slots-1:0][Slots-1:0] beaten_by;
  logic [Slots-1:0][RankWidth-1:0] rank;
  cluster_cand_t [Kept-1:0] placed;
  cluster_cand_t [Kept-1:0] sorted_q;
  logic sorted_valid_q;
  beat_t sorted_beat_q;
  serial_t sorted_serial_q;
  logic [IsoThrWidth-1:0] sorted_iso_thr_q;

  // Empty invalid slots and zero ET
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      entry[slot] = '0;
      if (valid_i && cand_i[slot].valid && cand_i[slot].et != '0) begin
        entry[slot] = cand_i[slot];
      end
    end
  end

  // Compare every pair, the lower slot wins a tie
  always_comb begin
    for (int first = 0; first < Slots; first++) begin
      for (int second = first + 1; second < Slots; second++) begin
        ahead[pair_index(first, second)] = cand_key(entry[first]) >= cand_key(entry[second]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry;
    ahead_q <= ahead;
    compare_beat_q <= beat_i;
    compare_serial_q <= serial_i;
    compare_iso_thr_q <= iso_thr_i;
  end

  // Count the entries ahead of each one
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      beaten_by[slot] = '0;
      for (int other = 0; other < Slots; other++) begin
        if (other < slot) begin
          beaten_by[slot][other] = ahead_q[pair_index(other, slot)];
        end else if (other > slot) begin
          beaten_by[slot][other] = !ahead_q[pair_index(slot, other)];
        end
      end
      rank[slot] = count_ones(beaten_by[slot]);
    end
  end

  // Place the leading entries by rank. With fewer slots than places the upper places stay
  // empty, so the rank is widened rather than the place cut to the rank width.
  always_comb begin
    placed = '0;
    for (int place = 0; place < Kept; place++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (int'(rank[slot]) == place) begin
          placed[place] |= entry_q[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sorted_q <= placed;
    sorted_beat_q <= compare_beat_q;
    sorted_serial_q <= compare_serial_q;
    sorted_iso_thr_q <= compare_iso_thr_q;
  end

  // Carry the beat strobe
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      sorted_valid_q  <= 1'b0;
    end else begin
      compare_valid_q <= valid_i;
      sorted_valid_q  <= compare_valid_q;
    end
  end

  assign valid_o = sorted_valid_q;
  assign beat_o = sorted_beat_q;
  assign serial_o = sorted_serial_q;
  assign iso_thr_o = sorted_iso_thr_q;
  assign cand_o = sorted_q;

endmodule
