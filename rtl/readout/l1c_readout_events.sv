// Readout event side

module l1c_readout_events
  import l1c_pkg::*;
  import l1c_readout_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
           l1c_cfg_if.unit                      cfg,
    output logic             [CfgDataWidth-1:0] cfg_rdata_o,
           l1c_fc_if.readout                    fc,

    // Ring
    input  logic                              ring_write_i,
    input  logic                              ring_written_i,
    input  serial_t                           latest_serial_i,
    input  crossing_t                         latest_crossing_i,
    input  serial_t                           overwritten_serial_i,
    input  logic      [WrittenCountWidth-1:0] written_count_i,
    output logic                              ring_read_o,
    output logic      [    RingAddrWidth-1:0] ring_addr_o,
    input  logic      [      StoredWidth-1:0] ring_data_i,

    // Stream
    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [AxisWidth-1:0] m_axis_tdata_o,
    output logic                 m_axis_tlast_o
);

  // Inputs the readout does not use
  logic unused_inputs;
  assign unused_inputs = ^{cfg.bank, cfg.realign, cfg.switch_request};

  // Settings and counters
  logic [LatencyWidth-1:0] latency;
  window_field_t length;
  window_field_t pre;
  logic [LevelWidth-1:0] high;
  logic [LevelWidth-1:0] low;
  logic drop;
  logic kept;
  logic no_data_sent;
  logic push_reserve;

  // Descriptor queue
  logic queue_full;
  logic queue_empty;
  logic push;
  descriptor_t push_descriptor;
  logic pop;
  descriptor_t queue_head;
  logic queue_head_overwritten;
  logic queue_behind;

  // Ring reads
  logic ring_grant;
  record_t ring_data;

  // Derandomizer
  logic derand_write;
  logic [DerandAddrWidth-1:0] derand_write_addr;
  record_t derand_write_data;
  logic derand_read;
  logic [DerandAddrWidth-1:0] derand_read_addr;
  logic derand_grant;
  record_t derand_read_data;
  logic header_write;
  logic [SlotWidth-1:0] header_slot;
  slot_header_t header;
  logic [SlotWidth-1:0] fetch_slot;
  slot_header_t fetch_header;
  logic [SlotWidth-1:0] load_slot;
  slot_header_t load_header;
  logic [SlotPointerWidth-1:0] done_pointer;
  logic [SlotPointerWidth-1:0] sent_pointer;

  // Busy
  logic accept_behind;
  logic oldest_valid;
  logic oldest_no_record;
  serial_t oldest_first_serial;
  logic oldest_overwritten;
  logic event_sent;

  assign kept = push_reserve;

  // Grant a ring read on a cycle without a record write, which has the port
  assign ring_grant = ring_read_o && !ring_write_i;

  // Widen the stored record to the derandomizer row, counts back in their words
  always_comb begin
    timing_counts_t counts;
    counts = ring_data_i[StoredCountsLsb+:$bits(timing_counts_t)];
    ring_data = '0;
    ring_data[StoredCountsLsb-1:0] = ring_data_i[StoredCountsLsb-1:0];
    ring_data[RecordFlaggedWord*LaneWordWidth+:TimingCountWidth] = counts.flagged_ecal;
    ring_data[RecordFlaggedWord*LaneWordWidth+RecordHcalLsb+:TimingCountWidth] =
        counts.flagged_hcal;
    ring_data[RecordRejectedWord*LaneWordWidth+:TimingCountWidth] = counts.rejected_ecal;
    ring_data[RecordRejectedWord*LaneWordWidth+RecordHcalLsb+:TimingCountWidth] =
        counts.rejected_hcal;
  end

  l1c_readout_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_valid_i   (cfg.valid),
      .cfg_write_i   (cfg.write),
      .cfg_addr_i    (cfg.addr),
      .cfg_wdata_i   (cfg.wdata),
      .cfg_rdata_o   (cfg_rdata_o),
      .latency_o     (latency),
      .length_o      (length),
      .pre_o         (pre),
      .high_o        (high),
      .low_o         (low),
      .drop_i        (drop),
      .no_data_sent_i(no_data_sent)
  );

  l1c_readout_accept u_accept (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .l1a_i            (fc.l1a),
      .l1a_crossing_i   (fc.l1a_crossing),
      .event_number_i   (fc.event_number),
      .orbit_count_i    (fc.orbit_count),
      .latency_i        (latency),
      .length_i         (length),
      .pre_i            (pre),
      .orbit_length_i   (cfg.orbit_length),
      .quadrant_i       (cfg.quadrant),
      .eta_side_i       (cfg.eta_side),
      .written_i        (ring_written_i),
      .latest_serial_i  (latest_serial_i),
      .latest_crossing_i(latest_crossing_i),
      .queue_full_i     (queue_full),
      .reserve_o        (push_reserve),
      .push_o           (push),
      .push_descriptor_o(push_descriptor),
      .behind_o         (accept_behind),
      .drop_o           (drop)
  );

  l1c_readout_queue u_queue (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .reserve_i           (push_reserve),
      .push_i              (push),
      .push_descriptor_i   (push_descriptor),
      .pop_i               (pop),
      .full_o              (queue_full),
      .empty_o             (queue_empty),
      .head_o              (queue_head),
      .head_overwritten_o  (queue_head_overwritten),
      .behind_o            (queue_behind),
      .written_i           (ring_written_i),
      .latest_serial_i     (latest_serial_i),
      .overwritten_serial_i(overwritten_serial_i)
  );

  l1c_readout_copy u_copy (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .queue_empty_i           (queue_empty),
      .queue_head_i            (queue_head),
      .queue_head_overwritten_i(queue_head_overwritten),
      .pop_o                   (pop),
      .ring_written_i          (ring_written_i),
      .latest_serial_i         (latest_serial_i),
      .overwritten_serial_i    (overwritten_serial_i),
      .written_count_i         (written_count_i),
      .ring_read_o             (ring_read_o),
      .ring_addr_o             (ring_addr_o),
      .ring_grant_i            (ring_grant),
      .ring_data_i             (ring_data),
      .sent_pointer_i          (sent_pointer),
      .derand_write_o          (derand_write),
      .derand_addr_o           (derand_write_addr),
      .derand_data_o           (derand_write_data),
      .header_write_o          (header_write),
      .header_slot_o           (header_slot),
      .header_o                (header),
      .done_pointer_o          (done_pointer),
      .oldest_valid_o          (oldest_valid),
      .oldest_no_record_o      (oldest_no_record),
      .oldest_first_serial_o   (oldest_first_serial),
      .oldest_overwritten_o    (oldest_overwritten)
  );

  l1c_readout_derand u_derand (
      .clk_i         (clk_i),
      .write_i       (derand_write),
      .write_addr_i  (derand_write_addr),
      .write_data_i  (derand_write_data),
      .read_i        (derand_read),
      .read_addr_i   (derand_read_addr),
      .read_grant_o  (derand_grant),
      .read_data_o   (derand_read_data),
      .header_write_i(header_write),
      .header_slot_i (header_slot),
      .header_i      (header),
      .fetch_slot_i  (fetch_slot),
      .fetch_header_o(fetch_header),
      .load_slot_i   (load_slot),
      .load_header_o (load_header)
  );

  l1c_readout_stream u_stream (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .done_pointer_i (done_pointer),
      .read_o         (derand_read),
      .read_addr_o    (derand_read_addr),
      .read_grant_i   (derand_grant),
      .read_data_i    (derand_read_data),
      .fetch_slot_o   (fetch_slot),
      .fetch_header_i (fetch_header),
      .load_slot_o    (load_slot),
      .load_header_i  (load_header),
      .sent_pointer_o (sent_pointer),
      .event_sent_o   (event_sent),
      .no_data_sent_o (no_data_sent),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o)
  );

  l1c_readout_busy u_busy (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .high_i               (high),
      .low_i                (low),
      .kept_i               (kept),
      .sent_i               (event_sent),
      .accept_behind_i      (accept_behind),
      .queue_behind_i       (queue_behind),
      .oldest_valid_i       (oldest_valid),
      .oldest_no_record_i   (oldest_no_record),
      .oldest_first_serial_i(oldest_first_serial),
      .oldest_overwritten_i (oldest_overwritten),
      .latest_serial_i      (latest_serial_i),
      .busy_o               (fc.busy),
      .drained_o            (fc.drained)
  );

  // Tell the rate counters of drops and of events sent
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fc.dropped    <= 1'b0;
      fc.event_sent <= 1'b0;
    end else begin
      fc.dropped    <= drop;
      fc.event_sent <= event_sent;
    end
  end

endmodule
