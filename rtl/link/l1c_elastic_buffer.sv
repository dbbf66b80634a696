// Lane elastic buffer

module l1c_elastic_buffer
  import l1c_pkg::*;
  import l1c_link_pkg::*;
#(
    localparam int unsigned AddrWidth = $clog2(BufferDepth)
) (
    input  logic                     clk_i,
    input  logic [    AddrWidth-1:0] write_addr_i,
    input  logic [LaneWordWidth-1:0] write_data_i,
    input  logic [    AddrWidth-1:0] read_addr_i,
    output logic [LaneWordWidth-1:0] read_data_o
);

  logic [BufferDepth-1:0][LaneWordWidth-1:0] word_q;

  // Write one word every cycle
  always_ff @(posedge clk_i) begin
    word_q[write_addr_i] <= write_data_i;
  end

  assign read_data_o = word_q[read_addr_i];

endmodule
