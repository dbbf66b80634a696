// Readout event flow checker

module l1c_readout_flow_checker
  import l1c_pkg::*;
  import l1c_readout_pkg::*;
#(
    parameter int unsigned StallBound = DerandRowsPerEvent + 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Accepts
    input logic          l1a_i,
    input logic          kept_i,
    input logic          drop_i,
    input event_number_t event_number_i,
    input logic          busy_i,

    // Busy levels and pending count
    input logic [      LevelWidth-1:0] high_i,
    input logic [    PendingWidth-1:0] pending_i,
    input logic [ QueueCountWidth-1:0] queue_reserved_i,
    input logic [SlotPointerWidth-1:0] alloc_pointer_i,

    // Derandomizer pointers
    input logic [SlotPointerWidth-1:0] done_pointer_i,
    input logic [SlotPointerWidth-1:0] sent_pointer_i,

    // Stream
    input logic          tvalid_i,
    input logic          tready_i,
    input event_number_t tdata_number_i,
    input logic          tlast_i
);

  localparam int unsigned InFlight = DescriptorDepth + DerandEvents;
  localparam int unsigned CountWidth = $clog2(InFlight + 1) + 1;
  localparam int unsigned StallWidth = $clog2(StallBound + 2);

  typedef logic [CountWidth-1:0] count_t;

  logic handshake;
  logic header_handshake;
  logic at_header_q;
  count_t kept_count_q;
  count_t sent_count_q;
  count_t outstanding;

  assign handshake = tvalid_i && tready_i;
  assign header_handshake = handshake && at_header_q;
  assign outstanding = kept_count_q - sent_count_q;

  // Count kept events and sent headers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      at_header_q  <= 1'b1;
      kept_count_q <= '0;
      sent_count_q <= '0;
    end else begin
      if (handshake) at_header_q <= tlast_i;
      if (kept_i) kept_count_q <= kept_count_q + 1'b1;
      if (header_handshake) sent_count_q <= sent_count_q + 1'b1;
    end
  end

  // Follow one kept event, chosen freely and held from the start. A proof covers every choice,
  // and each simulation run draws one from the random initial state.
  logic watch_seen_q;
  event_number_t watch_number_q;

`ifdef FORMAL
  // The proof script turns this undriven wire into a free constant by its attribute, because
  // the SystemVerilog frontend has no $anyconst.
  (* anyconst *) count_t watch_q;
`else
  count_t watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end
`endif

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_seen_q <= 1'b0;
    end else if (kept_i && kept_count_q == watch_q) begin
      watch_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (kept_i && kept_count_q == watch_q) watch_number_q <= event_number_i;
  end

  // Busy can only guard the queue while the high level is within its depth, as the register
  // rules keep it. Busy follows the level of the previous cycle.
  logic level_in_rules_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) level_in_rules_q <= 1'b0;
    else level_in_rules_q <= high_i <= LevelWidth'(DescriptorDepth);
  end

  // Pending events are the reserved descriptors and the allocated slots
  logic [PendingWidth-1:0] pending_expected;

  assign pending_expected = PendingWidth'(queue_reserved_i) +
      PendingWidth'(SlotPointerWidth'(alloc_pointer_i - sent_pointer_i));

  // Count stalled cycles while a complete event waits and the sink is ready
  logic [StallWidth-1:0] stall_q;
  logic waiting;

  assign waiting = done_pointer_i != sent_pointer_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (!tready_i || !waiting || handshake) begin
      stall_q <= '0;
    end else if (stall_q != '1) begin
      stall_q <= stall_q + 1'b1;
    end
  end

`ifdef FORMAL

  // Proof forms, one expression each
  event_in_accept_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(header_handshake && sent_count_q == watch_q) ||
      (watch_seen_q && tdata_number_i == watch_number_q));

  outstanding_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding <= count_t'(InFlight));

  no_event_without_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !header_handshake || outstanding != '0);

  drop_only_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drop_i || busy_i || !level_in_rules_q);

  pending_matches_queues :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_i == pending_expected);

  ready_sink_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tready_i && waiting && !handshake) || stall_q < StallWidth'(StallBound));

`else

  // Simulation forms
  event_in_accept_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_handshake && sent_count_q == watch_q |->
      watch_seen_q && tdata_number_i == watch_number_q)
  else $error("event %0d sent out of accept order", watch_q);

  outstanding_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding <= count_t'(InFlight))
  else $error("%0d kept events outstanding", outstanding);

  no_event_without_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_handshake |-> outstanding != '0)
  else $error("event header sent without a kept accept");

  drop_only_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1a_i && !busy_i && level_in_rules_q |-> !drop_i)
  else $error("accept dropped while busy was low");

  pending_matches_queues :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_i == pending_expected)
  else $error("pending count %0d, queues hold %0d", pending_i, pending_expected);

  ready_sink_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tready_i && waiting && !handshake |-> stall_q < StallWidth'(StallBound))
  else $error("complete event waited %0d cycles at a ready sink", stall_q + 1);

`endif

endmodule

bind l1c_readout l1c_readout_flow_checker u_readout_flow_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .l1a_i           (fc.l1a),
    .kept_i          (u_events.kept),
    .drop_i          (u_events.drop),
    .event_number_i  (fc.event_number),
    .busy_i          (fc.busy),
    .high_i          (u_events.high),
    .pending_i       (u_events.u_busy.pending_q),
    .queue_reserved_i(u_events.u_queue.reserved_q),
    .alloc_pointer_i (u_events.u_copy.alloc_pointer_q),
    .done_pointer_i  (u_events.done_pointer),
    .sent_pointer_i  (u_events.sent_pointer),
    .tvalid_i        (m_axis_tvalid_o),
    .tready_i        (m_axis_tready_i),
    .tdata_number_i  (m_axis_tdata_o[l1c_pkg::EventNumberWidth-1:0]),
    .tlast_i         (m_axis_tlast_o)
);
