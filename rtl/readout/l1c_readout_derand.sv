// Derandomizer memory and event headers

module l1c_readout_derand
  import l1c_pkg::*;
  import l1c_readout_pkg::*;
(
    input logic clk_i,

    // Copy writes, which always win the port
    input logic                          write_i,
    input logic    [DerandAddrWidth-1:0] write_addr_i,
    input record_t                       write_data_i,

    // Stream reads
    input  logic                          read_i,
    input  logic    [DerandAddrWidth-1:0] read_addr_i,
    output logic                          read_grant_o,
    output record_t                       read_data_o,

    // Event headers, one per slot
    input  logic                         header_write_i,
    input  logic         [SlotWidth-1:0] header_slot_i,
    input  slot_header_t                 header_i,
    input  logic         [SlotWidth-1:0] fetch_slot_i,
    output slot_header_t                 fetch_header_o,
    input  logic         [SlotWidth-1:0] load_slot_i,
    output slot_header_t                 load_header_o
);

  slot_header_t headers_q[DerandEvents];

  assign read_grant_o = read_i && !write_i;

  l1c_ram_sp #(
      .Depth(DerandDepth),
      .Width(RecordWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (write_i || read_i),
      .we_i   (write_i),
      .addr_i (write_i ? write_addr_i : read_addr_i),
      .wdata_i(write_data_i),
      .rdata_o(read_data_o)
  );

  // Store headers, read only once the slot is done
  always_ff @(posedge clk_i) begin
    if (header_write_i) headers_q[header_slot_i] <= header_i;
  end

  assign fetch_header_o = headers_q[fetch_slot_i];
  assign load_header_o  = headers_q[load_slot_i];

endmodule
