// Latency ring

module l1c_readout_ring
  import l1c_pkg::*;
  import l1c_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Crossing records
    input logic                                                  record_valid_i,
    input serial_t                                               record_serial_i,
    input crossing_t                                             record_crossing_i,
    input logic           [IntegrityWord-1:0][LaneWordWidth-1:0] record_word_i,
    input timing_counts_t                                        record_counts_i,

    // Copy reads, served on cycles without a record write
    output logic                     write_o,
    input  logic                     read_i,
    input  logic [RingAddrWidth-1:0] read_addr_i,
    output logic [  StoredWidth-1:0] read_data_o,

    // Latest record
    output logic                              written_o,
    output serial_t                           latest_serial_o,
    output crossing_t                         latest_crossing_o,
    output serial_t                           overwritten_serial_o,
    output logic      [WrittenCountWidth-1:0] written_count_o
);

  typedef logic [StoredWidth-1:0] stored_t;

  logic ram_request;
  logic [RingAddrWidth-1:0] ram_addr;
  logic [RingBankWidth-1:0] ram_bank;
  stored_t write_data;
  logic record_valid_q;
  serial_t record_serial_q;
  crossing_t record_crossing_q;
  logic [IntegrityWord-1:0][LaneWordWidth-1:0] record_word_q;
  timing_counts_t record_counts_q;
  stored_t bank_data[RingBanks];
  stored_t read_data_q;
  logic [RingBankWidth-1:0] read_bank_q;
  logic written_q;
  serial_t latest_serial_q;
  crossing_t latest_crossing_q;
  serial_t overwritten_serial_q;
  logic [WrittenCountWidth-1:0] written_count_q;

  // Register the record so that no port reaches a macro pin. The latest serial below still
  // follows the port. This is safe because the copy engine loses the port in the delayed write
  // cycle, so a read of a record always comes after its write.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) record_valid_q <= 1'b0;
    else record_valid_q <= record_valid_i;
  end

  // Capture the data without an enable to save area. Only a copy taken with a valid record is
  // written.
  always_ff @(posedge clk_i) begin
    record_serial_q   <= record_serial_i;
    record_crossing_q <= record_crossing_i;
    record_word_q     <= record_word_i;
    record_counts_q   <= record_counts_i;
  end

  // Build the stored record with its integrity word and counts
  always_comb begin
    write_data = '0;
    for (int w = 0; w < IntegrityWord; w++) begin
      write_data[w*LaneWordWidth+:LaneWordWidth] = record_word_q[w];
    end
    write_data[IntegrityWord*LaneWordWidth+:CrossingWidth] = record_crossing_q;
    write_data[IntegrityWord*LaneWordWidth+IntegritySerialLsb+:SerialWidth] = record_serial_q;
    write_data[StoredCountsLsb+:$bits(timing_counts_t)] = record_counts_q;
  end

  // Give the port to the record, else to the copy engine, which sees its grant from write_o
  assign write_o = record_valid_q;
  assign ram_request = record_valid_q || read_i;
  assign ram_addr = record_valid_q ? record_serial_q[RingAddrWidth-1:0] : read_addr_i;

  if (RingBanks > 1) begin : g_bank_select
    assign ram_bank = ram_addr[RingAddrWidth-1:RingBankAddrWidth];
  end else begin : g_single_bank
    assign ram_bank = '0;
  end

  for (genvar b = 0; b < RingBanks; b++) begin : g_banks
    logic select;

    assign select = ram_request && (ram_bank == RingBankWidth'(b));

    l1c_ram_sp #(
        .Depth(RingBankDepth),
        .Width(StoredWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (select),
        .we_i   (record_valid_q),
        .addr_i (ram_addr[RingBankAddrWidth-1:0]),
        .wdata_i(write_data),
        .rdata_o(bank_data[b])
    );
  end

  // Register the read data after the bank select, so that every port of the ring part starts at
  // a flop. The read still takes two cycles. The register takes the selected bank on every cycle
  // without an enable to save area, because the copy engine uses a word only in the cycle after
  // it is registered.
  always_ff @(posedge clk_i) begin
    read_bank_q <= ram_bank;
    read_data_q <= bank_data[read_bank_q];
  end

  assign read_data_o = read_data_q;

  // Follow the latest record, the serial it replaces in the ring, and count records since reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_q            <= 1'b0;
      latest_serial_q      <= '0;
      latest_crossing_q    <= '0;
      overwritten_serial_q <= '0;
      written_count_q      <= '0;
    end else if (record_valid_i) begin
      written_q            <= 1'b1;
      latest_serial_q      <= record_serial_i;
      latest_crossing_q    <= record_crossing_i;
      overwritten_serial_q <= record_serial_i - serial_t'(RingDepth);
      if (written_count_q != WrittenCountWidth'(RingDepth)) begin
        written_count_q <= written_count_q + 1'b1;
      end
    end
  end

  assign written_o = written_q;
  assign latest_serial_o = latest_serial_q;
  assign latest_crossing_o = latest_crossing_q;
  assign overwritten_serial_o = overwritten_serial_q;
  assign written_count_o = written_count_q;

endmodule
