// Merge sorter checker

module l1c_merge_sort_checker
  import l1c_pkg::*;
  import l1c_merge_pkg::*;
#(
    parameter int unsigned Kept = ObjectsPerClass
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                cand_valid_i,
    input beat_t                               cand_beat_i,
    input serial_t                             cand_serial_i,
    input logic                                sorted_valid_i,
    input cluster_cand_t [           Kept-1:0] sorted_i,
    input logic                                open_i,
    input cluster_cand_t [           Kept-1:0] held_i,
    input logic                                rho_valid_i,
    input serial_t                             rho_serial_i,
    input logic                                objects_valid_i,
    input serial_t                             objects_serial_i,
    input object_t       [ObjectsPerClass-1:0] objects_obj_i
);

  localparam int unsigned Latency = 14;

  // The read point lets rho of a crossing arrive at most this many cycles after its beat 9 on the
  // cand bus, and at most RhoEarlyBound cycles before it. Outside these bounds the store misses.
  localparam int unsigned RhoLateBound = 11;
  localparam int unsigned RhoEarlyBound = 28;

  localparam int unsigned ArrivalBits = 3;
  localparam int unsigned Arrivals = 1 << ArrivalBits;
  localparam beat_t FirstBeat = '0;
  localparam beat_t LastBeat = beat_t'(BeatsPerCrossing - 1);

  logic open_q;
  logic [Latency-1:0] due_q;
  serial_t [Latency-1:0] serial_q;
  beat_t beat_q;
  logic cand_valid_q;
  int unsigned cycles_since_valid;
  int unsigned now_q;
  logic [Arrivals-1:0] arrival_valid_q;
  serial_t [Arrivals-1:0] arrival_serial_q;
  int unsigned arrival_cycle_q[Arrivals];
  logic [RhoLateBound:0] last_beat_q;
  serial_t [RhoLateBound:0] last_serial_q;
  int unsigned last_cycle_q[RhoLateBound+1];
  logic [ArrivalBits-1:0] late_index;
  logic rho_in_window;
  logic sorted_order_bad;
  logic held_order_bad;
  logic objects_order_bad;
  logic objects_empty_bad;

  // Expect a result for every crossing whose first beat came after reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      due_q <= '0;
      cand_valid_q <= 1'b0;
    end else begin
      if (cand_valid_i && cand_beat_i == FirstBeat) begin
        open_q <= 1'b1;
      end
      due_q <= {due_q[Latency-2:0], cand_valid_i && cand_beat_i == LastBeat && open_q};
      cand_valid_q <= cand_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    serial_q <= {serial_q[Latency-2:0], cand_serial_i};
    beat_q   <= cand_beat_i;
  end

  // Note when rho of each serial arrives
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q <= 0;
      arrival_valid_q <= '0;
    end else begin
      now_q <= now_q + 1;
      if (rho_valid_i) begin
        arrival_valid_q[rho_serial_i[ArrivalBits-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rho_valid_i) begin
      arrival_serial_q[rho_serial_i[ArrivalBits-1:0]] <= rho_serial_i;
      arrival_cycle_q[rho_serial_i[ArrivalBits-1:0]]  <= now_q;
    end
  end

  // Look for rho of each crossing when its late bound ends
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_beat_q <= '0;
    end else begin
      last_beat_q <= {
        last_beat_q[RhoLateBound-1:0], cand_valid_i && cand_beat_i == LastBeat && open_q
      };
    end
  end

  always_ff @(posedge clk_i) begin
    last_serial_q   <= {last_serial_q[RhoLateBound-1:0], cand_serial_i};
    last_cycle_q[0] <= now_q;
    for (int stage = 1; stage <= RhoLateBound; stage++) begin
      last_cycle_q[stage] <= last_cycle_q[stage-1];
    end
  end

  assign late_index = last_serial_q[RhoLateBound][ArrivalBits-1:0];
  assign rho_in_window = arrival_valid_q[late_index] &&
      arrival_serial_q[late_index] == last_serial_q[RhoLateBound] &&
      arrival_cycle_q[late_index] + RhoEarlyBound >= last_cycle_q[RhoLateBound];

  // Track the output pulse spacing
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycles_since_valid <= BeatsPerCrossing;
    end else if (objects_valid_i) begin
      cycles_since_valid <= 1;
    end else if (cycles_since_valid < BeatsPerCrossing) begin
      cycles_since_valid <= cycles_since_valid + 1;
    end
  end

  // Check the order of the presorted, held and sent lists
  always_comb begin
    sorted_order_bad = 1'b0;
    held_order_bad   = 1'b0;
    for (int place = 1; place < Kept; place++) begin
      if (cand_key(sorted_i[place-1]) < cand_key(sorted_i[place])) begin
        sorted_order_bad = 1'b1;
      end
      if (cand_key(held_i[place-1]) < cand_key(held_i[place])) begin
        held_order_bad = 1'b1;
      end
    end
  end

  always_comb begin
    objects_order_bad = 1'b0;
    objects_empty_bad = 1'b0;
    for (int place = 0; place < ObjectsPerClass; place++) begin
      if (place > 0 && object_key(objects_obj_i[place-1]) < object_key(objects_obj_i[place])) begin
        objects_order_bad = 1'b1;
      end
      if (objects_obj_i[place].et == '0 && objects_obj_i[place] != '0) begin
        objects_empty_bad = 1'b1;
      end
      if (objects_obj_i[place].quality[QualityWidth-1:QualityIsolated+1] != '0) begin
        objects_empty_bad = 1'b1;
      end
      if (place >= Kept && objects_obj_i[place] != '0) begin
        objects_empty_bad = 1'b1;
      end
    end
  end

  // Beats of a crossing follow each other
  beats_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_valid_q && beat_q != LastBeat |-> cand_valid_i && cand_beat_i == beat_q + 1'b1);

  crossing_starts_at_first_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_valid_q && beat_q == LastBeat && cand_valid_i |-> cand_beat_i == FirstBeat);

  presort_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sorted_valid_i |-> !sorted_order_bad);

  held_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_i |-> !held_order_bad);

  rho_within_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_beat_q[RhoLateBound] |-> rho_in_window);

  fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) objects_valid_i == due_q[Latency-1]);

  once_per_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      objects_valid_i |-> cycles_since_valid >= BeatsPerCrossing);

  serial_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      objects_valid_i |-> objects_serial_i == serial_q[Latency-1]);

  objects_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) objects_valid_i |-> !objects_order_bad);

  empty_words_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) objects_valid_i |-> !objects_empty_bad);

  // Flags and ties of the sent objects
  logic [ObjectsPerClass-1:0] sent;
  logic [ObjectsPerClass-1:0] isolated;
  logic [ObjectsPerClass-1:0] saturated;
  logic [ObjectsPerClass-2:0] tie;

  always_comb begin
    for (int index = 0; index < int'(ObjectsPerClass); index++) begin
      sent[index] = objects_obj_i[index].et != '0;
      isolated[index] = objects_obj_i[index].quality[QualityIsolated];
      saturated[index] = objects_obj_i[index].quality[QualitySaturated];
    end
    for (int index = 0; index + 1 < int'(ObjectsPerClass); index++) begin
      tie[index] = sent[index+1] && objects_obj_i[index].et == objects_obj_i[index+1].et;
    end
  end

  merge_object_isolated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) objects_valid_i && |(sent & isolated));

  merge_object_not_isolated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) objects_valid_i && |(sent & ~isolated));

  merge_object_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) objects_valid_i && |(sent & saturated));

  merge_et_tie :
  cover property (@(posedge clk_i) disable iff (!rst_ni) objects_valid_i && |tie);

  merge_twelve_sent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) objects_valid_i && &sent);

  // A crossing whose first beat came before reset ended is not sent
  merge_crossing_cut_by_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cand_valid_i && cand_beat_i == LastBeat && !open_q);

endmodule

bind l1c_merge_sort l1c_merge_sort_checker #(
    .Kept(Kept)
) u_merge_sort_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cand_valid_i(cand.tag.valid),
    .cand_beat_i(cand.tag.beat),
    .cand_serial_i(cand.tag.serial),
    .sorted_valid_i(sorted_valid),
    .sorted_i(sorted),
    .open_i(open_q),
    .held_i(held_q),
    .rho_valid_i(rho.valid),
    .rho_serial_i(rho.serial),
    .objects_valid_i(objects.valid),
    .objects_serial_i(objects.serial),
    .objects_obj_i(objects.obj)
);
