// Merge sorter rank checker

module l1c_merge_rank_checker
  import l1c_pkg::*;
  import l1c_merge_pkg::*;
#(
    parameter int unsigned Kept = ObjectsPerClass
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     restart_i,
    input cluster_cand_t [Kept-1:0] held_in_i,
    input cluster_cand_t [Kept-1:0] sorted_i,
    input cluster_cand_t [Kept-1:0] held_i
);

  localparam int unsigned Pool = 2 * Kept;
  localparam int unsigned CountWidth = $clog2(Pool + 1);

  typedef logic [CountWidth-1:0] count_t;

  // Keep the lists that fed the last merge. The held list is not reset, so only merges from the
  // first restart after reset on are judged.
  cluster_cand_t [Pool-1:0] pool_q;
  logic pool_valid_q;

  always_ff @(posedge clk_i) begin
    pool_q <= {sorted_i, held_in_i};
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) pool_valid_q <= 1'b0;
    else if (restart_i) pool_valid_q <= 1'b1;
  end

  // Rank every held entry against the pool it came from, empty places are zero
  logic [Kept-1:0] place_bad;

  always_comb begin
    count_t above;
    count_t level;
    count_t filled;
    logic found;
    filled = '0;
    for (int entry = 0; entry < Pool; entry++) begin
      filled += count_t'(pool_q[entry].valid);
    end
    for (int place = 0; place < Kept; place++) begin
      above = '0;
      level = '0;
      found = 1'b0;
      for (int entry = 0; entry < Pool; entry++) begin
        above += count_t'(cand_key(pool_q[entry]) > cand_key(held_i[place]));
        level += count_t'(cand_key(pool_q[entry]) >= cand_key(held_i[place]));
        found |= pool_q[entry] == held_i[place];
      end
      if (held_i[place].valid) begin
        place_bad[place] = !found || above > count_t'(place) || level <= count_t'(place);
      end else begin
        place_bad[place] = filled > count_t'(place) || held_i[place] != '0;
      end
    end
  end

`ifdef FORMAL

  // Proof form, one expression
  held_are_top_ranks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pool_valid_q || place_bad == '0);

`else

  // Simulation form
  held_are_top_ranks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_valid_q |-> place_bad == '0)
  else $error("held list is not the top %0d of the merge inputs, places %b", Kept, place_bad);

`endif

endmodule

bind l1c_merge_sort l1c_merge_rank_checker #(
    .Kept(Kept)
) u_merge_rank_checker (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .restart_i(restart),
    .held_in_i(held_in),
    .sorted_i (sorted),
    .held_i   (held_q)
);
