// Calibration table read-back

module l1c_tower_cal_readback
  import l1c_pkg::*;
  import l1c_tower_cal_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     cfg_valid_i,
    input  logic     cfg_write_i,
    input  address_t cfg_addr_i,
    input  word_t    cfg_wdata_i,
    input  logic     cfg_bank_i,
    output word_t    cfg_rdata_o
);

  localparam int unsigned ColumnSelectBits = $clog2(Columns);

  typedef logic [Banks-1:0][Kinds-1:0][Columns-1:0][Words-1:0] word_flags_t;

  // Copy of every column's tables
  // The column parts keep their own tables for the datapath. This copy is written by the same
  // access and serves reads, so the read data needs no path out of a column part.
  cal_table_t [Banks-1:0][Kinds-1:0][Columns-1:0] table_copy;

  l1c_tower_cal_table #(
      .FirstColumn (0),
      .TableColumns(Columns)
  ) u_table (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_valid_i(cfg_valid_i),
      .cfg_write_i(cfg_write_i),
      .cfg_addr_i (cfg_addr_i),
      .cfg_wdata_i(cfg_wdata_i),
      .cfg_bank_i (cfg_bank_i),
      .table_o    (table_copy)
  );

  // Decode the register access
  logic    read_hit;
  logic    column_mapped;
  logic    read_kind;
  column_t read_column;

  assign read_hit = column_mapped && (cfg_addr_i.table_select == EcalTable ||
                                         cfg_addr_i.table_select == HcalTable);
  assign read_kind = cfg_addr_i.table_select == HcalTable;
  assign read_column = cfg_addr_i.column;

  // Leave the columns past a reduced grid unmapped
  if (Columns < (1 << ColumnBits)) begin : g_reduced_columns
    assign column_mapped = read_column < ColumnBits'(Columns);
  end else begin : g_all_columns
    assign column_mapped = 1'b1;
  end

  // Select the addressed word
  function automatic word_t table_word(cal_table_t entry, int unsigned word);
    case (word)
      WordSlopes: return entry.slopes;
      WordOffsetsLow: return entry.offsets_low;
      WordOffsetsHigh: return entry.offsets_high;
      default: return word_t'(entry.breakpoints);
    endcase
  endfunction

  word_flags_t addressed;
  word_t       read_word;

  always_comb begin
    addressed = '0;
    addressed[cfg_bank_i][read_kind][read_column[ColumnSelectBits-1:0]][cfg_addr_i.word] = read_hit;
  end

  // Read the addressed word
  always_comb begin
    read_word = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int kind = 0; kind < Kinds; kind++) begin
        for (int column = 0; column < Columns; column++) begin
          for (int word = 0; word < Words; word++) begin
            read_word |= table_word(table_copy[bank][kind][column], word) &
                {CfgDataWidth{addressed[bank][kind][column][word]}};
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_rdata_o <= '0;
    end else if (cfg_valid_i && !cfg_write_i && read_hit) begin
      cfg_rdata_o <= read_word;
    end else begin
      cfg_rdata_o <= '0;
    end
  end

endmodule
