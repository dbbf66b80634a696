// CRC-32 step over one lane word

module l1c_out_crc64
  import l1c_pkg::*;
#(
    localparam int unsigned CrcWidth = 32
) (
    input  logic [     CrcWidth-1:0] crc_i,
    input  logic [LaneWordWidth-1:0] data_i,
    output logic [     CrcWidth-1:0] crc_o
);

  localparam int unsigned TermWidth = CrcWidth + LaneWordWidth;

  typedef logic [TermWidth-1:0] term_t;
  typedef term_t [CrcWidth-1:0] matrix_t;

  // Shift one word through the register, most significant bit first
  function automatic logic [CrcWidth-1:0] serial_step(logic [CrcWidth-1:0] state,
                                                      logic [LaneWordWidth-1:0] word);
    for (int position = LaneWordWidth - 1; position >= 0; position--) begin
      if (state[CrcWidth-1] ^ word[position]) begin
        state = (state << 1) ^ CrcPolynomial;
      end else begin
        state = state << 1;
      end
    end
    return state;
  endfunction

  // Response of the step to every state and data bit
  function automatic matrix_t step_matrix();
    matrix_t matrix;
    term_t basis;
    logic [CrcWidth-1:0] response;
    matrix = '0;
    for (int term = 0; term < TermWidth; term++) begin
      basis = term_t'(1) << term;
      response = serial_step(basis[CrcWidth-1:0], basis[TermWidth-1:CrcWidth]);
      for (int row = 0; row < CrcWidth; row++) begin
        matrix[row][term] = response[row];
      end
    end
    return matrix;
  endfunction

  localparam matrix_t StepMatrix = step_matrix();

  always_comb begin
    for (int row = 0; row < CrcWidth; row++) begin
      crc_o[row] = ^(StepMatrix[row] &{data_i, crc_i});
    end
  end

endmodule
