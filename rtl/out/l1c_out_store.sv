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

  logic [Depth-1:0] entry_valid_q;
  serial_t [Depth-1:0] entry_serial_q;
  logic [Depth-1:0][Width-1:0] entry_data_q;
  logic [IndexBits-1:0] write_index;
  logic [IndexBits-1:0] read_index;
  logic stored_hit;
  logic bypass_hit;

  assign write_index = write_serial_i[IndexBits-1:0];
  assign read_index  = read_serial_i[IndexBits-1:0];

  // Write the entry of the serial
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else if (write_i) begin
      entry_valid_q[write_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      entry_serial_q[write_index] <= write_serial_i;
      entry_data_q[write_index]   <= write_data_i;
    end
  end

  // Read the entry, or the write of this cycle when bypassed
  assign stored_hit = entry_valid_q[read_index] && entry_serial_q[read_index] == read_serial_i;
  assign bypass_hit = Bypass && write_i && write_serial_i == read_serial_i;
  assign read_hit_o = stored_hit || bypass_hit;

  always_comb begin
    if (bypass_hit) begin
      read_data_o = write_data_i;
    end else if (stored_hit) begin
      read_data_o = entry_data_q[read_index];
    end else begin
      read_data_o = '0;
    end
  end

endmodule
