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
    input logic             l1a_i,
    input crossing_t        l1a_crossing_i,
    input logic      [31:0] orbit_count_i,
    input logic             counter_reset_i,
    input logic             readout_enable_i,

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

  assign fc.l1a = l1a_i;
  assign fc.l1a_crossing = l1a_crossing_i;
  assign fc.orbit_count = orbit_count_i;
  assign fc.resync = 1'b0;
  assign fc.counter_reset = counter_reset_i;
  assign fc.readout_enable = readout_enable_i;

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
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  start_in_reset :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Count events sent, to show that the order proof's depth reuses every slot
  logic [2:0] events_sent_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      events_sent_q <= '0;
    end else if (m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o && events_sent_q != '1) begin
      events_sent_q <= events_sent_q + 1'b1;
    end
  end

  every_slot_reused :
  cover property (@(posedge clk_i) rst_ni &&
      events_sent_q == 3'(2 * DescriptorDepth) && events_sent_q == 3'(2 * DerandEvents));

endmodule
