// Proof start in reset

module l1c_formal_reset (
    input logic clk_i,
    input logic rst_ni
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  start_in_reset :
  assume property (@(posedge clk_i) started_q || !rst_ni);

endmodule
