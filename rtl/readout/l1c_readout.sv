// Latency ring and readout

module l1c_readout
  import l1c_pkg::*;
  import l1c_readout_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
           l1c_cfg_if.unit                       cfg,
    output logic              [CfgDataWidth-1:0] cfg_rdata_o,
           l1c_fc_if.readout                     fc,
           l1c_record_if.sink                    record,
    output logic                                 m_axis_tvalid_o,
    input  logic                                 m_axis_tready_i,
    output logic              [   AxisWidth-1:0] m_axis_tdata_o,
    output logic                                 m_axis_tlast_o
);

  // Ring
  logic ring_write;
  logic ring_written;
  serial_t latest_serial;
  crossing_t latest_crossing;
  serial_t overwritten_serial;
  logic [WrittenCountWidth-1:0] written_count;
  logic ring_read;
  logic [RingAddrWidth-1:0] ring_addr;
  logic [StoredWidth-1:0] ring_data;
  timing_counts_t record_counts;

  // Store only the count fields of the words past the quality word
  logic unused_words;
  assign unused_words = ^record.word[RecordWords-1:IntegrityWord];

  assign record_counts.flagged_ecal = record.word[RecordFlaggedWord][TimingCountWidth-1:0];
  assign record_counts.flagged_hcal =
      record.word[RecordFlaggedWord][RecordHcalLsb+:TimingCountWidth];
  assign record_counts.rejected_ecal = record.word[RecordRejectedWord][TimingCountWidth-1:0];
  assign record_counts.rejected_hcal =
      record.word[RecordRejectedWord][RecordHcalLsb+:TimingCountWidth];

  l1c_readout_ring u_ring (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .record_valid_i      (record.valid),
      .record_serial_i     (record.serial),
      .record_crossing_i   (record.crossing),
      .record_word_i       (record.word[IntegrityWord-1:0]),
      .record_counts_i     (record_counts),
      .write_o             (ring_write),
      .read_i              (ring_read),
      .read_addr_i         (ring_addr),
      .read_data_o         (ring_data),
      .written_o           (ring_written),
      .latest_serial_o     (latest_serial),
      .latest_crossing_o   (latest_crossing),
      .overwritten_serial_o(overwritten_serial),
      .written_count_o     (written_count)
  );

  l1c_readout_events u_events (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg                 (cfg),
      .cfg_rdata_o         (cfg_rdata_o),
      .fc                  (fc),
      .ring_write_i        (ring_write),
      .ring_written_i      (ring_written),
      .latest_serial_i     (latest_serial),
      .latest_crossing_i   (latest_crossing),
      .overwritten_serial_i(overwritten_serial),
      .written_count_i     (written_count),
      .ring_read_o         (ring_read),
      .ring_addr_o         (ring_addr),
      .ring_data_i         (ring_data),
      .m_axis_tvalid_o     (m_axis_tvalid_o),
      .m_axis_tready_i     (m_axis_tready_i),
      .m_axis_tdata_o      (m_axis_tdata_o),
      .m_axis_tlast_o      (m_axis_tlast_o)
  );

endmodule
