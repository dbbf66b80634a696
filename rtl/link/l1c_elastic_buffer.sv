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

  // Write one word every cycle and read into the macro's output register. Every port must come
  // straight from a flop, because the macro clock arrives late enough to break hold at the fast
  // corner.
  l1c_ram_dp #(
      .Depth      (BufferDepth),
      .Width      (LaneWordWidth),
      .ReadLatency(1),
      .ForceMacros(1'b1)
  ) u_ram (
      .clk_i       (clk_i),
      .write_i     (1'b1),
      .write_addr_i(write_addr_i),
      .write_data_i(write_data_i),
      .read_i      (1'b1),
      .read_addr_i (read_addr_i),
      .read_data_o (read_data_o)
  );

endmodule
