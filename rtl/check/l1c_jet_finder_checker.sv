// Jet finder checker

module l1c_jet_finder_checker
  import l1c_pkg::*;
#(
    localparam int unsigned BinColumns = 5,
    localparam int unsigned PositionWidth = CorePositionWidth
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic [JetSlots-1:0][ RowsPerGroup-1:0][BinColumns-1:0] slot_hit_i,
    input logic [JetSlots-1:0]                                    slot_restart_i,
    input logic [JetSlots-1:0]                                    slot_valid_i,
    input logic [JetSlots-1:0][PositionWidth-1:0]                 slot_phi_i,
    input logic [JetSlots-1:0][PositionWidth-1:0]                 slot_eta_i,
    input logic                                                   slots_done_i,
    input logic                                                   cand_valid_i
);

  localparam int unsigned SeedRadius = 4;

  logic [JetSlots-1:0] slot_multiple;
  logic [JetSlots-1:0] slot_refilled;
  logic seeds_close;
  int unsigned cycles_since_cand;

  // Count seeds per slot in one beat and over the crossing
  always_comb begin
    for (int slot = 0; slot < JetSlots; slot++) begin
      slot_multiple[slot] = $countones(slot_hit_i[slot]) > 1;
      slot_refilled[slot] = !slot_restart_i[slot] && slot_valid_i[slot] && |slot_hit_i[slot];
    end
  end

  // Compare every pair of held seeds
  always_comb begin
    int phi_distance;
    int eta_distance;
    seeds_close = 1'b0;
    for (int first = 0; first < JetSlots; first++) begin
      for (int second = first + 1; second < JetSlots; second++) begin
        phi_distance = int'(slot_phi_i[first]) - int'(slot_phi_i[second]);
        eta_distance = int'(slot_eta_i[first]) - int'(slot_eta_i[second]);
        if (phi_distance < 0) begin
          phi_distance = -phi_distance;
        end
        if (eta_distance < 0) begin
          eta_distance = -eta_distance;
        end
        if (slot_valid_i[first] && slot_valid_i[second] && phi_distance <= SeedRadius &&
            eta_distance <= SeedRadius) begin
          seeds_close = 1'b1;
        end
      end
    end
  end

  // Track the candidate pulse spacing
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycles_since_cand <= BeatsPerCrossing;
    end else if (cand_valid_i) begin
      cycles_since_cand <= 1;
    end else if (cycles_since_cand < BeatsPerCrossing) begin
      cycles_since_cand <= cycles_since_cand + 1;
    end
  end

  one_seed_per_slot_in_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_multiple == '0);

  one_seed_per_slot_in_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_refilled == '0);

  seeds_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_done_i |-> !seeds_close);

  candidates_once_per_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_valid_i |-> cycles_since_cand >= BeatsPerCrossing);

endmodule

bind l1c_jet_finder l1c_jet_finder_checker u_jet_finder_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .slot_hit_i(slot_hit),
    .slot_restart_i(slot_restart),
    .slot_valid_i(slot_valid_q),
    .slot_phi_i(slot_phi_q),
    .slot_eta_i(slot_eta_q),
    .slots_done_i(done_q),
    .cand_valid_i(cand.valid)
);
