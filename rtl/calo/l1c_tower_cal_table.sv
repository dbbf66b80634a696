// Calibration tables of a column group

module l1c_tower_cal_table
  import l1c_pkg::*;
  import l1c_tower_cal_pkg::*;
#(
    parameter int unsigned FirstColumn = 0
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               cfg_valid_i,
    input  logic                                               cfg_write_i,
    input  address_t                                           cfg_addr_i,
    input  word_t                                              cfg_wdata_i,
    input  logic                                               cfg_bank_i,
    output word_t                                              cfg_rdata_o,
    output cal_table_t [Banks-1:0][Kinds-1:0][PartColumns-1:0] table_o
);

  localparam int unsigned ColumnSelectBits = $clog2(PartColumns);

  typedef logic [Banks-1:0][Kinds-1:0][PartColumns-1:0][Words-1:0] word_flags_t;

  cal_table_t   [Banks-1:0][Kinds-1:0][PartColumns-1:0] table_q;

  // Decode the register access
  logic    cal_hit;
  logic    column_mapped;
  logic    cal_kind;
  column_t cal_column;

  assign cal_hit = column_mapped && (cfg_addr_i.table_select == EcalTable ||
                                         cfg_addr_i.table_select == HcalTable);
  assign cal_kind = cfg_addr_i.table_select == HcalTable;
  assign cal_column = cfg_addr_i.column;

  // Map the columns of this group only
  assign column_mapped = cal_column[ColumnBits-1:ColumnSelectBits] ==
      (ColumnBits - ColumnSelectBits)'(FirstColumn >> ColumnSelectBits);

  word_flags_t addressed;

  always_comb begin
    addressed = '0;
    addressed[cfg_bank_i][cal_kind][cal_column[ColumnSelectBits-1:0]][cfg_addr_i.word] = cal_hit;
  end

  // Register the write
  // Each word keeps its write enable in both polarities, so a table bit maps to one AND-OR cell
  // instead of a multiplexer. Reset sets every enable and loads the identity in the next cycle.
  word_flags_t write_q;
  word_flags_t keep_q;
  cal_table_t  write_entry_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_q       <= '1;
      keep_q        <= '0;
      write_entry_q <= CalIdentity;
    end else begin
      write_q <= (cfg_valid_i && cfg_write_i) ? addressed : '0;
      keep_q <= (cfg_valid_i && cfg_write_i) ? ~addressed : '1;
      write_entry_q <= '{
          breakpoints: cfg_wdata_i[BreakpointWordWidth-1:0],
          offsets_high: cfg_wdata_i,
          offsets_low: cfg_wdata_i,
          slopes: cfg_wdata_i
      };
    end
  end

  // Write the tables
  // A write lands two cycles after its access, so a read in the next cycle returns the old
  // word. The APB slave leaves at least one idle cycle after every write.
  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < Banks; bank++) begin
      for (int kind = 0; kind < Kinds; kind++) begin
        for (int column = 0; column < PartColumns; column++) begin
          table_q[bank][kind][column].slopes <=
              (write_entry_q.slopes & {CfgDataWidth{write_q[bank][kind][column][WordSlopes]}}) |
              (table_q[bank][kind][column].slopes &
               {CfgDataWidth{keep_q[bank][kind][column][WordSlopes]}});
          table_q[bank][kind][column].offsets_low <=
              (write_entry_q.offsets_low &
               {CfgDataWidth{write_q[bank][kind][column][WordOffsetsLow]}}) |
              (table_q[bank][kind][column].offsets_low &
               {CfgDataWidth{keep_q[bank][kind][column][WordOffsetsLow]}});
          table_q[bank][kind][column].offsets_high <=
              (write_entry_q.offsets_high &
               {CfgDataWidth{write_q[bank][kind][column][WordOffsetsHigh]}}) |
              (table_q[bank][kind][column].offsets_high &
               {CfgDataWidth{keep_q[bank][kind][column][WordOffsetsHigh]}});
          table_q[bank][kind][column].breakpoints <=
              (write_entry_q.breakpoints &
               {BreakpointWordWidth{write_q[bank][kind][column][WordBreakpoints]}}) |
              (table_q[bank][kind][column].breakpoints &
               {BreakpointWordWidth{keep_q[bank][kind][column][WordBreakpoints]}});
        end
      end
    end
  end

  assign table_o = table_q;

  // Select the addressed word
  function automatic word_t table_word(cal_table_t entry, int unsigned word);
    case (word)
      WordSlopes: return entry.slopes;
      WordOffsetsLow: return entry.offsets_low;
      WordOffsetsHigh: return entry.offsets_high;
      default: return word_t'(entry.breakpoints);
    endcase
  endfunction

  // Read the addressed word
  // A group whose columns are not addressed returns zero, so the unit ORs the groups' words.
  word_t read_word;

  always_comb begin
    read_word = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int kind = 0; kind < Kinds; kind++) begin
        for (int column = 0; column < PartColumns; column++) begin
          for (int word = 0; word < Words; word++) begin
            read_word |= table_word(table_q[bank][kind][column], word) &
                {CfgDataWidth{addressed[bank][kind][column][word]}};
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_rdata_o <= '0;
    end else if (cfg_valid_i && !cfg_write_i && cal_hit) begin
      cfg_rdata_o <= read_word;
    end else begin
      cfg_rdata_o <= '0;
    end
  end

endmodule
