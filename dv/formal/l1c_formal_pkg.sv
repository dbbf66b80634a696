// Proof harness constants

package l1c_formal_pkg;

  // Alignment states as the deskew encodes them. The SystemVerilog frontend cannot reach the
  // deskew's own state names through the hierarchy, so they are repeated here, and
  // proof_sizes.sh stops a timebase proof when the deskew's codes differ.
  localparam logic [2:0] AlignSearch = 3'd1;
  localparam logic [2:0] AlignWindow = 3'd2;
  localparam logic [2:0] AlignSwitch = 3'd3;
  localparam logic [2:0] AlignDone = 3'd4;

endpackage
