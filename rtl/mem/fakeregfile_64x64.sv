// Simulation model of the fakeregfile_64x64 macro

module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] memory[64];

  // Write the bits whose mask bit is set
  always_ff @(posedge wclk) begin
    if (wen_in) memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
  end

  // The output register is not held, so a cycle without a read leaves it unknown.
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= memory[raddr_in];
    else rdata_out <= 'x;
  end

endmodule
