// CRC-32 step over one lane word

module l1c_crc32_step
  import l1c_pkg::*;
  import l1c_link_pkg::*;
(
    input  logic [     CrcWidth-1:0] crc_i,
    input  logic [LaneWordWidth-1:0] data_i,
    output logic [     CrcWidth-1:0] crc_o
);

  localparam int unsigned InputWidth = LaneWordWidth + CrcWidth;

  typedef logic [CrcWidth-1:0][InputWidth-1:0] crc_matrix_t;

  // Shift a word in from its most significant bit, one bit at a time
  function automatic logic [CrcWidth-1:0] shift_word(logic [CrcWidth-1:0] crc,
                                                     logic [LaneWordWidth-1:0] data);
    for (int bit_index = LaneWordWidth - 1; bit_index >= 0; bit_index--) begin
      if (crc[CrcWidth-1] ^ data[bit_index]) begin
        crc = {crc[CrcWidth-2:0], 1'b0} ^ CrcPolynomial;
      end else begin
        crc = {crc[CrcWidth-2:0], 1'b0};
      end
    end
    return crc;
  endfunction

  // Build the XOR matrix of the step from the response to every single input bit
  function automatic crc_matrix_t step_matrix();
    crc_matrix_t matrix;
    logic [InputWidth-1:0] unit;
    logic [CrcWidth-1:0] response;
    matrix = '0;
    for (int column = 0; column < InputWidth; column++) begin
      unit = '0;
      unit[column] = 1'b1;
      response = shift_word(unit[CrcWidth-1:0], unit[InputWidth-1:CrcWidth]);
      for (int row = 0; row < CrcWidth; row++) begin
        matrix[row][column] = response[row];
      end
    end
    return matrix;
  endfunction

  localparam crc_matrix_t StepMatrix = step_matrix();

  // Reduce each output bit as one balanced XOR tree
  always_comb begin
    for (int row = 0; row < CrcWidth; row++) begin
      crc_o[row] = ^({data_i, crc_i} & StepMatrix[row]);
    end
  end

endmodule
