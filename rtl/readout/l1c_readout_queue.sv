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
    output descriptor_t head_o,
    output logic        head_overwritten_o,

    // A queued window past the ring lifetime
    output logic behind_o,

    // Ring writes
    input logic    written_i,
    input serial_t latest_serial_i,
    input serial_t overwritten_serial_i
);

  logic [QueueIndexWidth-1:0] write_index_q;
  logic [QueueIndexWidth-1:0] read_index_q;
  logic [QueueCountWidth-1:0] reserved_q;
  logic [QueueCountWidth-1:0] count_q;
  serial_t first_serial_q[DescriptorDepth];
  logic [DescriptorDepth-1:0] overwritten_q;
  logic [DescriptorDepth-1:0] hit;
  logic [DescriptorDepth-1:0] watched_q;
  logic [DescriptorDepth-1:0] behind_q;
  logic [DescriptorDepth-1:0] behind_hit;
  serial_t push_behind;
  logic push_overwritten;
  logic push_lifetime;
  serial_t lifetime_serial;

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

  // Store the event fields, the head is read in the same cycle
  l1c_ram_dp #(
      .Depth      (DescriptorDepth),
      .Width      ($bits(event_info_t)),
      .ReadLatency(0)
  ) u_ram (
      .clk_i       (clk_i),
      .write_i     (push_i),
      .write_addr_i(write_index_q),
      .write_data_i(push_descriptor_i.info),
      .read_i      (1'b1),
      .read_addr_i (read_index_q),
      .read_data_o (head_o.info)
  );

  // Flag a window whose first record is already overwritten at the push
  assign push_behind = latest_serial_i - push_descriptor_i.first_serial;
  assign push_overwritten = written_i && !push_behind[SerialWidth-1] &&
      (push_behind >= serial_t'(RingDepth));

  // Keep first serials in flops and watch each one for its overwrite. A window can wait in the
  // queue past the 16-bit serial, after which the ring again holds a record with its serial, so
  // the overwrite is remembered rather than found at the copy.
  for (genvar e = 0; e < DescriptorDepth; e++) begin : g_entries
    assign hit[e] = written_i && (overwritten_serial_i == first_serial_q[e]);

    always_ff @(posedge clk_i) begin
      if (push_i && write_index_q == QueueIndexWidth'(e)) begin
        first_serial_q[e] <= push_descriptor_i.first_serial;
        overwritten_q[e]  <= push_overwritten;
      end else if (hit[e]) begin
        overwritten_q[e] <= 1'b1;
      end
    end
  end

  // Flag a window already past the ring lifetime at the push
  assign push_lifetime = written_i && !push_behind[SerialWidth-1] &&
      (push_behind >= serial_t'(LifetimeLimit));
  assign lifetime_serial = latest_serial_i - serial_t'(LifetimeLimit);

  // Watch every queued window with a record for the ring lifetime, not only the head, because a
  // later window can lie further behind than an older one that waits for its own records. As
  // for the overwrite, the flag is remembered, because the distance wraps after a long wait.
  for (genvar e = 0; e < DescriptorDepth; e++) begin : g_lifetime
    assign behind_hit[e] = written_i && (lifetime_serial == first_serial_q[e]);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        watched_q[e] <= 1'b0;
      end else if (push_i && write_index_q == QueueIndexWidth'(e)) begin
        watched_q[e] <= !push_descriptor_i.info.no_record;
      end else if (pop_i && read_index_q == QueueIndexWidth'(e)) begin
        watched_q[e] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_i && write_index_q == QueueIndexWidth'(e)) behind_q[e] <= push_lifetime;
      else if (behind_hit[e]) behind_q[e] <= 1'b1;
    end
  end

  assign behind_o = |(watched_q & (behind_q | behind_hit));

  assign head_o.first_serial = first_serial_q[read_index_q];
  assign head_overwritten_o = overwritten_q[read_index_q] || hit[read_index_q];

  assign full_o = reserved_q == QueueCountWidth'(DescriptorDepth);
  assign empty_o = count_q == '0;

endmodule
