// Result store indexed by serial

module l1c_out_store
  import l1c_pkg::*;
#(
    parameter int unsigned Width     = 32,
    parameter int unsigned IndexBits = 1,
    parameter bit          Bypass    = 1'b0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                write_i,
    input  serial_t             write_serial_i,
    input  logic    [Width-1:0] write_data_i,
    input  serial_t             read_serial_i,
    output logic    [Width-1:0] read_data_o,
    output logic                read_hit_o
);

  localparam int unsigned Depth = 1 << IndexBits;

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
  assign write_entry = '{serial: write_serial_i, data: write_data_i};

  // Write the entry of the serial
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else if (write_i) begin
      entry_valid_q[write_index] <= 1'b1;
    end
  end

  // Keep the serial beside its data
  l1c_ram_dp #(
      .Depth      (Depth),
      .Width      ($bits(entry_t)),
      .ReadLatency(0)
  ) u_ram (
      .clk_i       (clk_i),
      .write_i     (write_i),
      .write_addr_i(write_index),
      .write_data_i(write_entry),
      .read_i      (1'b1),
      .read_addr_i (read_index),
      .read_data_o (read_entry)
  );

  // Read the entry, or the write of this cycle when bypassed
  assign stored_hit = entry_valid_q[read_index] && read_entry.serial == read_serial_i;
  assign bypass_hit = Bypass && write_i && write_serial_i == read_serial_i;
  assign read_hit_o = stored_hit || bypass_hit;

  always_comb begin
    if (bypass_hit) begin
      read_data_o = write_data_i;
    end else if (stored_hit) begin
      read_data_o = read_entry.data;
    end else begin
      read_data_o = '0;
    end
  end

endmodule
