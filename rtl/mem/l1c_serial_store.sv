// Serial-indexed result store

module l1c_serial_store
  import l1c_pkg::*;
#(
    parameter  int unsigned IndexBits        = 1,
    parameter  int unsigned Width            = 1,
    // Set where the first crossing read after reset may have been cut by reset and never written
    /* verilator lint_off UNUSEDPARAM */
    parameter  bit          MissUntilWritten = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    // Set where a crossing may be read in the cycle it is written
    parameter  bit          Bypass           = 1'b0,
    localparam int unsigned Depth            = 1 << IndexBits
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                write_i,
    input  serial_t             write_serial_i,
    input  logic    [Width-1:0] write_data_i,
    // Asserted where the reader takes the data, even if it addresses the store every cycle
    input  logic                read_i,
    input  serial_t             read_serial_i,
    output logic    [Width-1:0] read_data_o,
    output logic                read_hit_o
);

  typedef struct packed {
    serial_t          serial;
    logic [Width-1:0] data;
  } entry_t;

  logic [Depth-1:0] entry_valid_q;
  logic [IndexBits-1:0] write_index;
  logic [IndexBits-1:0] read_index;
  entry_t write_entry;
  entry_t read_entry;
  logic stored_hit;
  logic bypass_hit;

  assign write_index = write_serial_i[IndexBits-1:0];
  assign read_index  = read_serial_i[IndexBits-1:0];

  // Mark the entry written. The valid bits stay in flops because the RAM has no reset.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else if (write_i) begin
      entry_valid_q[write_index] <= 1'b1;
    end
  end

  // Keep serial and payload together
  assign write_entry.serial = write_serial_i;
  assign write_entry.data   = write_data_i;

  l1c_ram_dp #(
      .Depth      (Depth),
      .Width      ($bits(entry_t)),
      .ReadLatency(0)
  ) u_ram (
      .clk_i       (clk_i),
      .write_i     (write_i),
      .write_addr_i(write_index),
      .write_data_i(write_entry),
      .read_i      (read_i),
      .read_addr_i (read_index),
      .read_data_o (read_entry)
  );

  // Hit only on the reader's own crossing
  assign stored_hit  = entry_valid_q[read_index] && read_entry.serial == read_serial_i;

  // Pass the write of this cycle through when bypassed
  assign bypass_hit  = Bypass && write_i && write_serial_i == read_serial_i;
  assign read_hit_o  = stored_hit || bypass_hit;
  assign read_data_o = bypass_hit ? write_data_i : read_entry.data;

endmodule
