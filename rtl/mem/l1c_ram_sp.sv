// One-port RAM wrapper

module l1c_ram_sp #(
    parameter  int unsigned Depth     = 512,
    parameter  int unsigned Width     = 1536,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef SYNTHESIS

  // Pick the macro by depth
  localparam int unsigned MacroWidth = 256;
  localparam int unsigned MacroDepth = (Depth > 128) ? 256 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned MacroRows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned MacroColumns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedWidth = MacroColumns * MacroWidth;
  localparam int unsigned RowWidth = (MacroRows > 1) ? $clog2(MacroRows) : 1;

  logic [MacroAddrWidth-1:0] macro_addr;
  logic [RowWidth-1:0] row;
  logic [RowWidth-1:0] row_q;
  logic [PaddedWidth-1:0] wdata_padded;
  logic [MacroRows-1:0][PaddedWidth-1:0] macro_rdata;

  // Take the low address bits, zero-extended when the memory is shallower than one macro
  assign macro_addr = MacroAddrWidth'(addr_i);
  always_comb begin
    wdata_padded = '0;
    wdata_padded[Width-1:0] = wdata_i;
  end

  // Split the address into row and macro address
  if (MacroRows > 1) begin : g_row
    assign row = addr_i[AddrWidth-1:MacroAddrWidth];
  end else begin : g_single_row
    assign row = '0;
  end

  // Remember the row of the last read
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) row_q <= row;
  end

  for (genvar r = 0; r < MacroRows; r++) begin : g_rows
    logic select;
    assign select = req_i && (row == RowWidth'(r));

    for (genvar c = 0; c < MacroColumns; c++) begin : g_columns
      if (MacroDepth == 256) begin : g_deep
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (select),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
            .rd_out (macro_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_shallow
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (select),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
            .rd_out (macro_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  assign rdata_o = macro_rdata[row_q][Width-1:0];

`else

  logic [Width-1:0] memory[Depth];

  // Write, or read with one cycle of latency
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) memory[addr_i] <= wdata_i;
      else rdata_o <= memory[addr_i];
    end
  end

`endif

endmodule
