// Clustering checker

module l1c_cluster_checker
  import l1c_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic          [SitesPerBeat-1:0] eg_seed_i,
    input logic          [SitesPerBeat-1:0] tau_seed_i,
    input tag_t                             site_tag_i,
    input tag_t                             eg_tag_i,
    input tag_t                             tau_tag_i,
    input cluster_cand_t [ClusterSlots-1:0] eg_cand_i,
    input cluster_cand_t [ClusterSlots-1:0] tau_cand_i
);

  localparam int unsigned BinColumns = 2;
  localparam int unsigned Bins = CoreColumns / BinColumns;
  localparam int unsigned SlotsPerBin = ClusterSlots / Bins;

  logic eg_bin_full;
  logic tau_bin_full;
  logic eg_seeds_touch;
  logic tau_seeds_touch;
  logic eg_slot_valid;
  logic tau_slot_valid;
  logic eg_slot_misplaced;
  logic tau_slot_misplaced;

  // Count seeds per bin of the beat
  always_comb begin
    int eg_count;
    int tau_count;
    eg_bin_full  = 1'b0;
    tau_bin_full = 1'b0;
    for (int bin = 0; bin < int'(Bins); bin++) begin
      eg_count  = 0;
      tau_count = 0;
      for (int offset = 0; offset < int'(RowsPerGroup); offset++) begin
        for (int column = 0; column < int'(BinColumns); column++) begin
          eg_count += int'(eg_seed_i[offset*CoreColumns+bin*BinColumns+column]);
          tau_count += int'(tau_seed_i[offset*CoreColumns+bin*BinColumns+column]);
        end
      end
      if (eg_count > int'(SlotsPerBin)) begin
        eg_bin_full = 1'b1;
      end
      if (tau_count > int'(SlotsPerBin)) begin
        tau_bin_full = 1'b1;
      end
    end
  end

  // Look for two seeds side by side within the beat
  function automatic logic seeds_touch(logic [SitesPerBeat-1:0] seed);
    logic touch;
    int   site;
    touch = 1'b0;
    for (int offset = 0; offset < int'(RowsPerGroup); offset++) begin
      for (int column = 0; column < int'(CoreColumns); column++) begin
        site = offset * int'(CoreColumns) + column;
        if (seed[site]) begin
          if (column + 1 < int'(CoreColumns)) begin
            touch |= seed[site+1];
          end
          if (offset + 1 < int'(RowsPerGroup)) begin
            touch |= seed[site+int'(CoreColumns)];
            if (column > 0) begin
              touch |= seed[site+int'(CoreColumns)-1];
            end
            if (column + 1 < int'(CoreColumns)) begin
              touch |= seed[site+int'(CoreColumns)+1];
            end
          end
        end
      end
    end
    return touch;
  endfunction

  assign eg_seeds_touch  = seeds_touch(eg_seed_i);
  assign tau_seeds_touch = seeds_touch(tau_seed_i);

  // Check every valid slot against its bin
  always_comb begin
    eg_slot_valid = 1'b0;
    tau_slot_valid = 1'b0;
    eg_slot_misplaced = 1'b0;
    tau_slot_misplaced = 1'b0;
    for (int slot = 0; slot < int'(ClusterSlots); slot++) begin
      eg_slot_valid |= eg_cand_i[slot].valid;
      tau_slot_valid |= tau_cand_i[slot].valid;
      if (eg_cand_i[slot].valid &&
          (int'(eg_cand_i[slot].eta) / int'(BinColumns) != slot / int'(SlotsPerBin) ||
           int'(eg_cand_i[slot].phi) >= int'(CoreRows) || eg_cand_i[slot].et == '0)) begin
        eg_slot_misplaced = 1'b1;
      end
      if (tau_cand_i[slot].valid &&
          (int'(tau_cand_i[slot].eta) / int'(BinColumns) != slot / int'(SlotsPerBin) ||
           int'(tau_cand_i[slot].phi) >= int'(CoreRows) || tau_cand_i[slot].et == '0 ||
           tau_cand_i[slot].shape)) begin
        tau_slot_misplaced = 1'b1;
      end
    end
  end

  eg_two_seeds_per_bin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !eg_bin_full);

  tau_two_seeds_per_bin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tau_bin_full);

  eg_seeds_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !eg_seeds_touch);

  tau_seeds_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tau_seeds_touch);

  seeds_on_valid_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !site_tag_i.valid |-> eg_seed_i == '0 && tau_seed_i == '0);

  tag_passes_through :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && $past(
      rst_ni, 2
  ) |-> eg_tag_i == $past(
      site_tag_i, 2
  ));

  classes_share_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eg_tag_i == tau_tag_i);

  eg_cand_on_valid_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eg_slot_valid |-> eg_tag_i.valid);

  tau_cand_on_valid_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tau_slot_valid |-> tau_tag_i.valid);

  eg_cand_in_own_bin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !eg_slot_misplaced);

  tau_cand_in_own_bin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tau_slot_misplaced);

  // Count seeds and candidates of each crossing
  localparam int unsigned CountWidth = 8;
  localparam beat_t FirstSiteBeat = beat_t'(3);
  localparam beat_t LastSiteBeat = beat_t'(BeatsPerCrossing - 1);

  typedef logic [CountWidth-1:0] count_t;

  count_t eg_seeds_q;
  count_t eg_seeds_done_q;
  count_t eg_cands_q;
  count_t tau_cands_q;
  count_t eg_beat_cands;
  count_t tau_beat_cands;
  count_t eg_seed_beat;

  assign eg_beat_cands  = count_t'($countones(slot_valid(eg_cand_i)));
  assign tau_beat_cands = count_t'($countones(slot_valid(tau_cand_i)));
  assign eg_seed_beat   = count_t'($countones(eg_seed_i));

  function automatic logic [ClusterSlots-1:0] slot_valid(cluster_cand_t [ClusterSlots-1:0] cand);
    for (int slot = 0; slot < int'(ClusterSlots); slot++) begin
      slot_valid[slot] = cand[slot].valid;
    end
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      eg_seeds_q      <= '0;
      eg_seeds_done_q <= '0;
      eg_cands_q      <= '0;
      tau_cands_q     <= '0;
    end else begin
      if (site_tag_i.valid && site_tag_i.beat == '0) begin
        eg_seeds_q <= '0;
      end else if (site_tag_i.valid) begin
        eg_seeds_q <= eg_seeds_q + eg_seed_beat;
      end
      if (site_tag_i.valid && site_tag_i.beat == LastSiteBeat) begin
        eg_seeds_done_q <= eg_seeds_q + eg_seed_beat;
      end
      if (eg_tag_i.valid) begin
        eg_cands_q <= eg_tag_i.beat == '0 ? '0 : eg_cands_q + eg_beat_cands;
      end
      if (tau_tag_i.valid) begin
        tau_cands_q <= tau_tag_i.beat == '0 ? '0 : tau_cands_q + tau_beat_cands;
      end
    end
  end

  // Full beats and full crossings
  eg_28_candidates_on_one_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      eg_tag_i.valid && eg_beat_cands == count_t'(ClusterSlots));

  tau_28_candidates_on_one_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      tau_tag_i.valid && tau_beat_cands == count_t'(ClusterSlots));

  eg_over_12_candidates_in_crossing :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      eg_tag_i.valid && eg_tag_i.beat == LastSiteBeat &&
      eg_cands_q + eg_beat_cands > count_t'(ObjectsPerClass));

  tau_over_12_candidates_in_crossing :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      tau_tag_i.valid && tau_tag_i.beat == LastSiteBeat &&
      tau_cands_q + tau_beat_cands > count_t'(ObjectsPerClass));

  // First and last beats that carry core sites (row groups 2 and 8)
  eg_candidate_on_first_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      eg_tag_i.valid && eg_tag_i.beat == FirstSiteBeat && eg_slot_valid);

  eg_candidate_on_last_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      eg_tag_i.valid && eg_tag_i.beat == LastSiteBeat && eg_slot_valid);

  tau_candidate_on_first_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      tau_tag_i.valid && tau_tag_i.beat == FirstSiteBeat && tau_slot_valid);

  tau_candidate_on_last_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      tau_tag_i.valid && tau_tag_i.beat == LastSiteBeat && tau_slot_valid);

  // An e/γ seed that gives no candidate, which only the H/E test can cause
  eg_hoe_veto :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      eg_tag_i.valid && eg_tag_i.beat == LastSiteBeat &&
      eg_cands_q + eg_beat_cands < eg_seeds_done_q);

  // Candidate flags
  eg_shape_passed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eg_tag_i.valid && |(slot_valid(
      eg_cand_i
  ) & slot_shape(
      eg_cand_i
  )));

  eg_shape_failed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eg_tag_i.valid && |(slot_valid(
      eg_cand_i
  ) & ~slot_shape(
      eg_cand_i
  )));

  eg_saturated_candidate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eg_tag_i.valid && |(slot_valid(
      eg_cand_i
  ) & slot_sat(
      eg_cand_i
  )));

  tau_saturated_candidate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tau_tag_i.valid && |(slot_valid(
      tau_cand_i
  ) & slot_sat(
      tau_cand_i
  )));

  function automatic logic [ClusterSlots-1:0] slot_shape(cluster_cand_t [ClusterSlots-1:0] cand);
    for (int slot = 0; slot < int'(ClusterSlots); slot++) begin
      slot_shape[slot] = cand[slot].shape;
    end
  endfunction

  function automatic logic [ClusterSlots-1:0] slot_sat(cluster_cand_t [ClusterSlots-1:0] cand);
    for (int slot = 0; slot < int'(ClusterSlots); slot++) begin
      slot_sat[slot] = cand[slot].sat;
    end
  endfunction

endmodule

bind l1c_cluster l1c_cluster_checker u_cluster_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .eg_seed_i(eg_seed),
    .tau_seed_i(tau_seed),
    .site_tag_i(site.tag),
    .eg_tag_i(egamma.tag),
    .tau_tag_i(tau.tag),
    .eg_cand_i(egamma.cand),
    .tau_cand_i(tau.cand)
);
