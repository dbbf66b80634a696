// Readout proof harness

module l1c_readout_formal
  import l1c_pkg::*;
  import l1c_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration writes
    input logic                         cfg_valid_i,
    input logic                         cfg_write_i,
    input logic      [CfgAddrWidth-1:0] cfg_addr_i,
    input logic      [CfgDataWidth-1:0] cfg_wdata_i,
    input crossing_t                    orbit_length_i,

    // Fast commands
    input logic                            l1a_i,
    input crossing_t                       l1a_crossing_i,
    input logic      [OrbitCountWidth-1:0] orbit_count_i,
    input logic                            counter_reset_i,

    // Crossing records
    input logic                                           record_valid_i,
    input serial_t                                        record_serial_i,
    input crossing_t                                      record_crossing_i,
    input logic      [RecordWords-1:0][LaneWordWidth-1:0] record_word_i,

    // Stream
    input  logic       m_axis_tready_i,
    output logic       m_axis_tvalid_o,
    output beat_data_t m_axis_tdata_o,
    output logic       m_axis_tlast_o
);

  l1c_cfg_if cfg ();
  l1c_fc_if fc ();
  l1c_record_if record ();
  logic [CfgDataWidth-1:0] cfg_rdata;

  assign cfg.valid = cfg_valid_i;
  assign cfg.write = cfg_write_i;
  assign cfg.addr = cfg_addr_i;
  assign cfg.wdata = cfg_wdata_i;
  assign cfg.bank = 1'b0;
  assign cfg.quadrant = 2'd0;
  assign cfg.eta_side = 1'b0;
  assign cfg.orbit_length = orbit_length_i;
  assign cfg.realign = 1'b0;
  assign cfg.switch_request = 1'b0;

  // Number the accepts as the control unit does, the count before each accept's own step
  event_number_t event_number_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) event_number_q <= '0;
    else if (counter_reset_i) event_number_q <= '0;
    else if (l1a_i) event_number_q <= event_number_q + 1'b1;
  end

  assign fc.l1a = l1a_i;
  assign fc.l1a_crossing = l1a_crossing_i;
  assign fc.event_number = event_number_q;
  assign fc.orbit_count = orbit_count_i;

  assign record.valid = record_valid_i;
  assign record.serial = record_serial_i;
  assign record.crossing = record_crossing_i;
  assign record.word = record_word_i;

  l1c_readout u_readout (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg            (cfg),
      .cfg_rdata_o    (cfg_rdata),
      .fc             (fc),
      .record         (record),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o)
  );

  // Start in reset
  l1c_formal_reset u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

`ifdef ORDER_INDUCTION
  `define READOUT_INDUCTION
`endif
`ifdef SERVE_INDUCTION
  `define READOUT_INDUCTION
`endif

`ifdef READOUT_INDUCTION

  // Strengthen the induction of the order and service proofs with invariants of the copy engine
  // and the stream pointers
  localparam logic [1:0] CopyIdle = 2'd0;
  localparam logic LoadRecords = 1'b1;

  typedef logic [SlotPointerWidth-1:0] pointer_t;

  logic copy_busy;
  logic last_response;
  pointer_t allocated;
  pointer_t done;
  pointer_t loaded;

  assign last_response =
      (u_readout.u_events.u_copy.pending_valid_q && u_readout.u_events.u_copy.pending_last_q) ||
      (u_readout.u_events.u_copy.response_valid_q && u_readout.u_events.u_copy.response_last_q);
  assign copy_busy = u_readout.u_events.u_copy.state_q != CopyIdle || last_response;
  assign allocated =
      u_readout.u_events.u_copy.alloc_pointer_q - u_readout.u_events.u_stream.sent_pointer_q;
  assign done =
      u_readout.u_events.u_copy.done_pointer_q - u_readout.u_events.u_stream.sent_pointer_q;
  assign loaded =
      u_readout.u_events.u_stream.load_pointer_q - u_readout.u_events.u_stream.sent_pointer_q;

  copy_holds_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_readout.u_events.u_copy.alloc_pointer_q - u_readout.u_events.u_copy.done_pointer_q ==
      pointer_t'(copy_busy) &&
      (!last_response || u_readout.u_events.u_copy.state_q == CopyIdle) &&
      (!copy_busy || u_readout.u_events.u_copy.slot_q ==
       SlotWidth'(u_readout.u_events.u_copy.alloc_pointer_q - 1'b1)) &&
      (!u_readout.u_events.u_copy.pending_valid_q ||
       u_readout.u_events.u_copy.pending_row_q[DerandAddrWidth-1:RecordIndexWidth] ==
       u_readout.u_events.u_copy.slot_q) &&
      (!u_readout.u_events.u_copy.response_valid_q ||
       u_readout.u_events.u_copy.response_row_q[DerandAddrWidth-1:RecordIndexWidth] ==
       u_readout.u_events.u_copy.slot_q));

  pointers_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      allocated <= pointer_t'(DerandEvents) && done <= allocated && loaded <= done);

  logic at_header;
  logic out_valid;
  logic out_last;
  logic loading_records;

  assign at_header = u_readout.u_readout_flow_checker.at_header_q;
  assign out_valid = u_readout.u_events.u_stream.tvalid_q;
  assign out_last = u_readout.u_events.u_stream.tlast_q;
  assign loading_records = u_readout.u_events.u_stream.phase_q == LoadRecords;

  stream_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loaded == pointer_t'(out_valid && out_last) &&
      (!loading_records || (loaded == '0 && done != '0)) &&
      (!(at_header && loading_records) || (out_valid && !out_last)) &&
      (at_header || loading_records || (out_valid && out_last)) &&
      (!(at_header && out_valid && !loading_records) || out_last));

`endif

`ifdef ORDER_INDUCTION

  // Tie the checker's counts and the watched event number to the accept pipeline, the queue,
  // the copy engine, the derandomizer headers and the stream. Event indices count kept accepts,
  // as the checker does.
  localparam int unsigned AcceptStages = 9;
  localparam int unsigned CountWidth = $clog2(DescriptorDepth + DerandEvents + 1) + 1;

  typedef logic [CountWidth-1:0] count_t;

  count_t stages_valid;
  count_t sent_index;
  count_t queue_index;
  logic   order_data_ok;

  assign sent_index = u_readout.u_readout_flow_checker.sent_count_q -
      count_t'(!u_readout.u_readout_flow_checker.at_header_q);
  assign queue_index = sent_index + count_t'(allocated);

  always_comb begin
    stages_valid = '0;
    for (int stage = 0; stage < AcceptStages; stage++) begin
      stages_valid = stages_valid + count_t'(u_readout.u_events.u_accept.stage_q[stage].valid);
    end
  end

  // Check the event number held for the watched event wherever it is
  function automatic logic holds_watch(count_t index, event_number_t number);
    return index != u_readout.u_readout_flow_checker.watch_q ||
        (u_readout.u_readout_flow_checker.watch_seen_q &&
         number == u_readout.u_readout_flow_checker.watch_number_q);
  endfunction

  always_comb begin
    count_t index;
    event_info_t entry;
    order_data_ok = 1'b1;

    // Output register
    if (u_readout.u_events.u_stream.tvalid_q && u_readout.u_readout_flow_checker.at_header_q &&
        !holds_watch(
            sent_index, u_readout.u_events.u_stream.tdata_q[EventNumberWidth-1:0]
        )) begin
      order_data_ok = 1'b0;
    end

    // Derandomizer headers of completed slots
    for (int offset = 0; offset < DerandEvents; offset++) begin
      if (pointer_t'(offset) < done) begin
        index = sent_index + count_t'(offset);
        if (!holds_watch(
                index,
                u_readout.u_events.u_derand.headers_q[SlotWidth'(
                u_readout.u_events.u_stream.sent_pointer_q + pointer_t'(offset))].info.event_number
            )) begin
          order_data_ok = 1'b0;
        end
      end
    end

    // Event being copied
    if (copy_busy && !holds_watch(
            queue_index - 1'b1, u_readout.u_events.u_copy.work_q.info.event_number
        )) begin
      order_data_ok = 1'b0;
    end

    // Descriptor queue
    for (int offset = 0; offset < DescriptorDepth; offset++) begin
      if (QueueCountWidth'(offset) < u_readout.u_events.u_queue.count_q) begin
        entry = u_readout.u_events.u_queue.u_ram.g_flops.memory[QueueIndexWidth'(
            u_readout.u_events.u_queue.read_index_q + QueueIndexWidth'(offset))];
        if (!holds_watch(queue_index + count_t'(offset), entry.event_number)) begin
          order_data_ok = 1'b0;
        end
      end
    end

    // Accept pipeline, oldest stage first
    index = queue_index + count_t'(u_readout.u_events.u_queue.count_q);
    for (int stage = AcceptStages - 1; stage >= 0; stage--) begin
      if (u_readout.u_events.u_accept.stage_q[stage].valid) begin
        if (!holds_watch(index, u_readout.u_events.u_accept.stage_q[stage].info.event_number)) begin
          order_data_ok = 1'b0;
        end
        index = index + 1'b1;
      end
    end
  end

  queue_counts_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_readout.u_events.u_queue.count_q <= u_readout.u_events.u_queue.reserved_q &&
      u_readout.u_events.u_queue.reserved_q <= QueueCountWidth'(DescriptorDepth) &&
      u_readout.u_events.u_queue.write_index_q ==
      u_readout.u_events.u_queue.read_index_q +
      QueueIndexWidth'(u_readout.u_events.u_queue.count_q) &&
      count_t'(u_readout.u_events.u_queue.reserved_q) ==
      count_t'(u_readout.u_events.u_queue.count_q) + stages_valid);

  checker_counts_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_readout.u_readout_flow_checker.kept_count_q -
      u_readout.u_readout_flow_checker.sent_count_q ==
      count_t'(u_readout.u_events.u_queue.reserved_q) + count_t'(allocated) -
      count_t'(!u_readout.u_readout_flow_checker.at_header_q));

  event_numbers_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_data_ok);

`endif

`ifdef SERVE_INDUCTION

  // Count the records fetched ahead of the load position, which the record buffer and the read
  // in flight must hold. Every event between the two is complete, so its header is stable.
  localparam int unsigned RecordCountWidth = RecordIndexWidth + 1;
  localparam int unsigned AheadWidth = RecordCountWidth + SlotPointerWidth;

  typedef logic [RecordCountWidth-1:0] record_count_t;
  typedef logic [AheadWidth-1:0] ahead_t;

  pointer_t fetched;
  pointer_t fetch_lead;
  ahead_t ahead;
  ahead_t buffered;
  slot_header_t fetch_header;
  slot_header_t load_header;

  // Give the records an event leaves in the derandomizer
  function automatic record_count_t event_records(slot_header_t header);
    record_count_t records;
    records = record_count_t'(RecordIndexWidth'(header.info.length - 1'b1)) + 1'b1;
    return header.no_data ? '0 : records;
  endfunction

  assign fetched =
      u_readout.u_events.u_stream.fetch_pointer_q - u_readout.u_events.u_stream.sent_pointer_q;
  assign fetch_lead =
      u_readout.u_events.u_stream.fetch_pointer_q - u_readout.u_events.u_stream.load_pointer_q;
  assign fetch_header = u_readout.u_events.u_derand.headers_q[
      u_readout.u_events.u_stream.fetch_pointer_q[SlotWidth-1:0]];
  assign load_header = u_readout.u_events.u_derand.headers_q[
      u_readout.u_events.u_stream.load_pointer_q[SlotWidth-1:0]];
  assign buffered = ahead_t'(u_readout.u_events.u_stream.buffer_count_q) +
      ahead_t'(u_readout.u_events.u_stream.in_flight_q);

  always_comb begin
    ahead = ahead_t'(u_readout.u_events.u_stream.fetch_record_q);
    if (loading_records) ahead = ahead - ahead_t'(u_readout.u_events.u_stream.load_record_q);
    for (int offset = 0; offset < DerandEvents; offset++) begin
      if (pointer_t'(offset) < fetch_lead) begin
        ahead = ahead + ahead_t'(event_records(u_readout.u_events.u_derand.headers_q[SlotWidth'(
            u_readout.u_events.u_stream.load_pointer_q + pointer_t'(offset))]));
      end
    end
  end

  fetch_between_load_and_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loaded <= fetched && fetched <= done &&
      (fetched != done || u_readout.u_events.u_stream.fetch_record_q == '0) &&
      (fetched == done || (fetch_header.no_data ?
       u_readout.u_events.u_stream.fetch_record_q == '0 :
       u_readout.u_events.u_stream.fetch_record_q <=
       RecordIndexWidth'(fetch_header.info.length - 1'b1))));

  load_on_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!loading_records || (!load_header.no_data &&
       u_readout.u_events.u_stream.load_record_q <=
       RecordIndexWidth'(load_header.info.length - 1'b1))) &&
      (u_readout.u_events.u_stream.buffer_count_q != '0 ||
       u_readout.u_events.u_stream.load_beat_q == '0));

  buffer_holds_fetched_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buffered <= ahead_t'(2) && buffered == ahead);

`endif

endmodule
