// AXI4-Stream master with record prefetch

module l1c_readout_stream
  import l1c_pkg::*;
  import l1c_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Derandomizer
    input  logic         [SlotPointerWidth-1:0] done_pointer_i,
    output logic                                read_o,
    output logic         [ DerandAddrWidth-1:0] read_addr_o,
    input  logic                                read_grant_i,
    input  record_t                             read_data_i,
    output logic         [       SlotWidth-1:0] fetch_slot_o,
    input  slot_header_t                        fetch_header_i,
    output logic         [       SlotWidth-1:0] load_slot_o,
    input  slot_header_t                        load_header_i,
    output logic         [SlotPointerWidth-1:0] sent_pointer_o,

    // Sent events
    output logic event_sent_o,
    output logic no_data_sent_o,

    // Stream
    output logic       m_axis_tvalid_o,
    input  logic       m_axis_tready_i,
    output beat_data_t m_axis_tdata_o,
    output logic       m_axis_tlast_o
);

  localparam int unsigned Prefetch = 2;
  localparam int unsigned BufferCountWidth = $clog2(Prefetch + 1);

  typedef enum logic {
    LoadHeader,
    LoadRecords
  } load_phase_e;

  // Fetch side
  logic [SlotPointerWidth-1:0] fetch_pointer_q;
  logic [RecordIndexWidth-1:0] fetch_record_q;
  logic fetch_pending;
  logic fetch_last;
  logic in_flight_q;

  // Record buffer
  record_t buffer_q[Prefetch];
  logic buffer_write_q;
  logic buffer_read_q;
  logic [BufferCountWidth-1:0] buffer_count_q;
  logic buffer_pop;

  // Load side
  load_phase_e phase_q;
  logic [SlotPointerWidth-1:0] load_pointer_q;
  logic [RecordIndexWidth-1:0] load_record_q;
  logic [BeatIndexWidth-1:0] load_beat_q;
  logic [SlotPointerWidth-1:0] sent_pointer_q;
  logic load_pending;
  logic load_last_record;
  logic load_last_beat;
  logic out_ready;
  logic load_header;
  logic load_record;

  // Output register
  logic tvalid_q;
  beat_data_t tdata_q;
  logic tlast_q;
  logic no_data_q;
  logic handshake;

  // The fetch side needs no CRC flag
  logic unused_crc_error;
  assign unused_crc_error = fetch_header_i.crc_error;

  // Fetch records of complete events while the buffer has room
  assign fetch_slot_o = fetch_pointer_q[SlotWidth-1:0];
  assign fetch_pending = fetch_pointer_q != done_pointer_i;
  assign fetch_last = fetch_record_q == RecordIndexWidth'(fetch_header_i.info.length - 1'b1);
  assign read_o = fetch_pending && !fetch_header_i.no_data &&
      (buffer_count_q + BufferCountWidth'(in_flight_q) < BufferCountWidth'(Prefetch));
  assign read_addr_o = {fetch_pointer_q[SlotWidth-1:0], fetch_record_q};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fetch_pointer_q <= '0;
      fetch_record_q  <= '0;
      in_flight_q     <= 1'b0;
    end else begin
      in_flight_q <= read_grant_i;
      if (fetch_pending && fetch_header_i.no_data) begin
        fetch_pointer_q <= fetch_pointer_q + 1'b1;
      end else if (read_grant_i) begin
        if (fetch_last) begin
          fetch_record_q  <= '0;
          fetch_pointer_q <= fetch_pointer_q + 1'b1;
        end else begin
          fetch_record_q <= fetch_record_q + 1'b1;
        end
      end
    end
  end

  // Buffer read data
  always_ff @(posedge clk_i) begin
    if (in_flight_q) buffer_q[buffer_write_q] <= read_data_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      buffer_write_q <= 1'b0;
      buffer_read_q  <= 1'b0;
      buffer_count_q <= '0;
    end else begin
      if (in_flight_q) buffer_write_q <= !buffer_write_q;
      if (buffer_pop) buffer_read_q <= !buffer_read_q;
      buffer_count_q <= buffer_count_q + BufferCountWidth'(in_flight_q) -
          BufferCountWidth'(buffer_pop);
    end
  end

  // Load the next beat when the output register frees
  assign load_slot_o = load_pointer_q[SlotWidth-1:0];
  assign load_pending = load_pointer_q != done_pointer_i;
  assign load_last_record = load_record_q == RecordIndexWidth'(load_header_i.info.length - 1'b1);
  assign load_last_beat = load_beat_q == BeatIndexWidth'(BeatsPerRecord - 1);
  assign out_ready = !tvalid_q || m_axis_tready_i;
  assign load_header = out_ready && (phase_q == LoadHeader) && load_pending;
  assign load_record = out_ready && (phase_q == LoadRecords) && (buffer_count_q != '0);
  assign buffer_pop = load_record && load_last_beat;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q        <= LoadHeader;
      load_pointer_q <= '0;
      load_record_q  <= '0;
      load_beat_q    <= '0;
    end else if (load_header) begin
      if (load_header_i.no_data) begin
        load_pointer_q <= load_pointer_q + 1'b1;
      end else begin
        phase_q       <= LoadRecords;
        load_record_q <= '0;
        load_beat_q   <= '0;
      end
    end else if (load_record) begin
      if (!load_last_beat) begin
        load_beat_q <= load_beat_q + 1'b1;
      end else begin
        load_beat_q <= '0;
        if (load_last_record) begin
          phase_q        <= LoadHeader;
          load_pointer_q <= load_pointer_q + 1'b1;
        end else begin
          load_record_q <= load_record_q + 1'b1;
        end
      end
    end
  end

  // Output register holds until the sink takes it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tvalid_q  <= 1'b0;
      tlast_q   <= 1'b0;
      no_data_q <= 1'b0;
    end else if (out_ready) begin
      tvalid_q  <= load_header || load_record;
      tlast_q   <= load_header ? load_header_i.no_data : (load_last_record && load_last_beat);
      no_data_q <= load_header && load_header_i.no_data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_header) begin
      tdata_q <= header_beat(load_header_i);
    end else if (load_record) begin
      tdata_q <= buffer_q[buffer_read_q][load_beat_q*AxisWidth+:AxisWidth];
    end
  end

  // Free the slot once the last beat is taken
  assign handshake = tvalid_q && m_axis_tready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) sent_pointer_q <= '0;
    else if (handshake && tlast_q) sent_pointer_q <= sent_pointer_q + 1'b1;
  end

  assign sent_pointer_o = sent_pointer_q;
  assign event_sent_o = handshake && tlast_q;
  assign no_data_sent_o = handshake && tlast_q && no_data_q;

  assign m_axis_tvalid_o = tvalid_q;
  assign m_axis_tdata_o = tdata_q;
  assign m_axis_tlast_o = tlast_q;

endmodule
