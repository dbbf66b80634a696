// Serial store checker

module l1c_serial_store_checker
  import l1c_pkg::*;
#(
    parameter bit MissUntilWritten = 1'b0
) (
    input logic    clk_i,
    input logic    rst_ni,
    input logic    write_i,
    input logic    read_i,
    input serial_t read_serial_i,
    input logic    read_hit_i
);

  logic written_q;

  // Note the first write after reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else if (write_i) begin
      written_q <= 1'b1;
    end
  end

  // Every read finds the serial it asks for
  serial_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_i && (written_q || !MissUntilWritten) |-> read_hit_i)
  else $error("l1c_serial_store: read of serial %0d missed", read_serial_i);

  // Allowed miss before the first write
  store_missed_before_first_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_i && MissUntilWritten && !written_q && !read_hit_i);

endmodule

bind l1c_serial_store l1c_serial_store_checker #(
    .MissUntilWritten(MissUntilWritten)
) u_serial_store_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .write_i      (write_i),
    .read_i       (read_i),
    .read_serial_i(read_serial_i),
    .read_hit_i   (read_hit_o)
);
