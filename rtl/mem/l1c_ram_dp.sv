// Two-port RAM wrapper

module l1c_ram_dp #(
    parameter  int unsigned Depth       = 32,
    parameter  int unsigned Width       = 64,
    parameter  int unsigned ReadLatency = 1,
    parameter  bit          ForceMacros = 1'b0,
    localparam int unsigned AddrWidth   = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i,
    input  logic                 read_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] read_data_o
);

  localparam int unsigned FlopBits = 4096;
  localparam bit Large = Depth * Width > FlopBits;
  localparam bit MacroMapped = Large || ForceMacros;

  // Check the parameters
  if (Depth < 2) begin : g_depth_check
    $error("l1c_ram_dp: Depth %0d is below 2", Depth);
  end

  if (ReadLatency > 1) begin : g_latency_check
    $error("l1c_ram_dp: ReadLatency %0d is not 0 or 1", ReadLatency);
  end

  // The register file macros only have a registered read port.
  if (MacroMapped && ReadLatency != 1) begin : g_macro_check
    $error("l1c_ram_dp: %0d x %0d bits map to macros, which need ReadLatency 1", Depth, Width);
  end

  // Arrays of up to 4,096 bits are flops in every build unless ForceMacros is set, larger ones
  // are macros in synthesis.
  // A read and a write of the same address in one cycle return the old word in both mappings.
`ifdef SYNTHESIS
  localparam bit UseMacros = MacroMapped;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flops
    logic [Width-1:0] memory[Depth];

    // Write one word
    always_ff @(posedge clk_i) begin
      if (write_i) memory[write_addr_i] <= write_data_i;
    end

    // Read in the same cycle, or into an output register
    if (ReadLatency == 0) begin : g_read_now
      logic unused_read;

      assign unused_read = read_i;
      assign read_data_o = memory[read_addr_i];
    end else begin : g_read_registered
      always_ff @(posedge clk_i) begin
        if (read_i) read_data_o <= memory[read_addr_i];
      end
    end

  end else begin : g_macros

    // Pick the register file by depth
    localparam int unsigned MacroDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
    localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned MacroRows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned MacroColumns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedWidth = MacroColumns * MacroWidth;
    localparam int unsigned RowWidth = (MacroRows > 1) ? $clog2(MacroRows) : 1;

    logic [MacroAddrWidth-1:0] macro_write_addr;
    logic [MacroAddrWidth-1:0] macro_read_addr;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] read_row_q;
    logic [PaddedWidth-1:0] write_data_padded;
    logic [MacroRows-1:0][PaddedWidth-1:0] macro_read_data;

    // Pad the word to whole macros
    always_comb begin
      write_data_padded = '0;
      write_data_padded[Width-1:0] = write_data_i;
    end

    // Split each address into row and macro address
    assign macro_write_addr = MacroAddrWidth'(write_addr_i);
    assign macro_read_addr  = MacroAddrWidth'(read_addr_i);

    if (MacroRows > 1) begin : g_row
      assign write_row = write_addr_i[AddrWidth-1:MacroAddrWidth];
      assign read_row  = read_addr_i[AddrWidth-1:MacroAddrWidth];
    end else begin : g_single_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // Remember the row of the last read
    always_ff @(posedge clk_i) begin
      if (read_i) read_row_q <= read_row;
    end

    // Tile the macros. A set mask bit is taken to write its data bit, because the Liberty files
    // do not give the polarity.
    for (genvar r = 0; r < MacroRows; r++) begin : g_rows
      logic write_select;
      logic read_select;

      assign write_select = write_i && (write_row == RowWidth'(r));
      assign read_select  = read_i && (read_row == RowWidth'(r));

      for (genvar c = 0; c < MacroColumns; c++) begin : g_columns
        if (MacroDepth == 32) begin : g_depth32
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_select),
              .waddr_in (macro_write_addr),
              .wdata_in (write_data_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (read_select),
              .raddr_in (macro_read_addr),
              .rdata_out(macro_read_data[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 64) begin : g_depth64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_select),
              .waddr_in (macro_write_addr),
              .wdata_in (write_data_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (read_select),
              .raddr_in (macro_read_addr),
              .rdata_out(macro_read_data[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_depth128
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_select),
              .waddr_in (macro_write_addr),
              .wdata_in (write_data_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (read_select),
              .raddr_in (macro_read_addr),
              .rdata_out(macro_read_data[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Take the word in the cycle after read_i, because the macros do not hold it.
    assign read_data_o = macro_read_data[read_row_q][Width-1:0];

  end

endmodule
