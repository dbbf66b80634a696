// Descriptor queue

module l1c_readout_queue
  import l1c_pkg::*;
  import l1c_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Space is reserved at the accept and filled when the serials are known
    input  logic        reserve_i,
    input  logic        push_i,
    input  descriptor_t push_descriptor_i,
    input  logic        pop_i,
    output logic        full_o,
    output logic        empty_o,
    output descriptor_t head_o
);

  logic [QueueIndexWidth-1:0] write_index_q;
  logic [QueueIndexWidth-1:0] read_index_q;
  logic [QueueCountWidth-1:0] reserved_q;
  logic [QueueCountWidth-1:0] count_q;

  // Track reserved and filled entries
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      reserved_q    <= '0;
      count_q       <= '0;
    end else begin
      if (push_i) write_index_q <= write_index_q + 1'b1;
      if (pop_i) read_index_q <= read_index_q + 1'b1;
      reserved_q <= reserved_q + QueueCountWidth'(reserve_i) - QueueCountWidth'(pop_i);
      count_q    <= count_q + QueueCountWidth'(push_i) - QueueCountWidth'(pop_i);
    end
  end

  // Store entries, the head is read in the same cycle
  l1c_ram_dp #(
      .Depth      (DescriptorDepth),
      .Width      ($bits(descriptor_t)),
      .ReadLatency(0)
  ) u_ram (
      .clk_i       (clk_i),
      .write_i     (push_i),
      .write_addr_i(write_index_q),
      .write_data_i(push_descriptor_i),
      .read_i      (1'b1),
      .read_addr_i (read_index_q),
      .read_data_o (head_o)
  );

  assign full_o  = reserved_q == QueueCountWidth'(DescriptorDepth);
  assign empty_o = count_q == '0;

endmodule
