// Tower calibration

module l1c_tower_cal
  import l1c_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
           l1c_cfg_if.unit                        cfg,
    output logic               [CfgDataWidth-1:0] cfg_rdata_o,
           l1c_raw_if.sink                        raw,
           l1c_tower_if.source                    tower
);

  localparam int unsigned Banks = 2;
  localparam int unsigned Kinds = 2;
  localparam int unsigned KindEcal = 0;
  localparam int unsigned KindHcal = 1;
  localparam int unsigned Words = 4;
  localparam int unsigned Segments = 4;
  localparam int unsigned Breakpoints = Segments - 1;
  localparam int unsigned BreakpointWordWidth = Breakpoints * RawWidth;
  localparam int unsigned CalStages = 3;

  // Register address fields
  localparam int unsigned WordLsb = 2;
  localparam int unsigned WordBits = 2;
  localparam int unsigned ColumnLsb = WordLsb + WordBits;
  localparam int unsigned ColumnBits = 5;
  localparam int unsigned TableLsb = ColumnLsb + ColumnBits;
  localparam logic [CfgAddrWidth-TableLsb-1:0] EcalTable = RegCalEcal[CfgAddrWidth-1:TableLsb];
  localparam logic [CfgAddrWidth-TableLsb-1:0] HcalTable = RegCalHcal[CfgAddrWidth-1:TableLsb];

  // Calibration words
  localparam int unsigned WordSlopes = 0;
  localparam int unsigned WordOffsetsLow = 1;
  localparam int unsigned WordOffsetsHigh = 2;
  localparam int unsigned WordBreakpoints = 3;

  typedef logic [RawWidth-1:0] raw_t;
  typedef logic [CalWidth-1:0] cal_t;
  typedef logic [CalWidth:0] cal_wide_t;
  typedef logic [2*RawWidth-1:0] product_t;
  typedef logic [Segments-1:0] segment_select_t;
  typedef logic [CfgDataWidth-1:0] word_t;

  // One column's calibration words
  typedef struct packed {
    logic [BreakpointWordWidth-1:0] breakpoints;
    word_t                          offsets_high;
    word_t                          offsets_low;
    word_t                          slopes;
  } cal_table_t;

  localparam cal_table_t CalIdentity = '{
      breakpoints: 24'hC0_8040,
      offsets_high: 32'h6000_4000,
      offsets_low: 32'h2000_0000,
      slopes: 32'h8080_8080
  };

  typedef logic [Banks-1:0][Kinds-1:0][Columns-1:0][Words-1:0] word_flags_t;

  cal_table_t [     Banks-1:0][Kinds-1:0][Columns-1:0] table_q;

  // Decode the register access
  logic                                                cal_hit;
  logic                                                column_mapped;
  logic                                                cal_kind;
  logic       [ColumnBits-1:0]                         cal_column;
  logic       [  WordBits-1:0]                         cal_word;

  assign cal_hit = column_mapped && ((cfg.addr[CfgAddrWidth-1:TableLsb] == EcalTable) ||
                   (cfg.addr[CfgAddrWidth-1:TableLsb] == HcalTable));
  assign cal_kind = cfg.addr[CfgAddrWidth-1:TableLsb] == HcalTable;
  assign cal_column = cfg.addr[ColumnLsb+:ColumnBits];
  assign cal_word = cfg.addr[WordLsb+:WordBits];

  // Leave the columns past a reduced grid unmapped
  if (Columns < (1 << ColumnBits)) begin : g_reduced_columns
    assign column_mapped = cal_column < ColumnBits'(Columns);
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
    addressed[cfg.bank][cal_kind][cal_column[$clog2(Columns)-1:0]][cal_word] = cal_hit;
  end

  // Read the addressed word
  always_comb begin
    read_word = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int kind = 0; kind < Kinds; kind++) begin
        for (int column = 0; column < Columns; column++) begin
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
    end else if (cfg.valid && !cfg.write && cal_hit) begin
      cfg_rdata_o <= read_word;
    end else begin
      cfg_rdata_o <= '0;
    end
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
      write_q <= (cfg.valid && cfg.write) ? addressed : '0;
      keep_q <= (cfg.valid && cfg.write) ? ~addressed : '1;
      write_entry_q <= '{
          breakpoints: cfg.wdata[BreakpointWordWidth-1:0],
          offsets_high: cfg.wdata,
          offsets_low: cfg.wdata,
          slopes: cfg.wdata
      };
    end
  end

  // Write the tables
  // A write lands two cycles after its access, so a read in the next cycle returns the old
  // word. The APB slave leaves at least one idle cycle after every write.
  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < Banks; bank++) begin
      for (int kind = 0; kind < Kinds; kind++) begin
        for (int column = 0; column < Columns; column++) begin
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

  // Delay the tag, with the bank in both polarities
  // Each stage reads its own fields of the bank. The bank in use is never written, because
  // every write goes to the shadow bank and the switch waits for the pipeline to drain.
  tag_t [CalStages-1:0] tag_q;
  logic [CalStages-2:0] other_bank_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_q        <= '0;
      other_bank_q <= '1;
    end else begin
      tag_q        <= {tag_q[CalStages-2:0], raw.tag};
      other_bank_q <= {other_bank_q[CalStages-3:0], !raw.tag.bank};
    end
  end

  // Select the bank of each stage
  logic [Kinds-1:0][Columns-1:0][Breakpoints-1:0][RawWidth-1:0] breakpoints;
  logic [Kinds-1:0][Columns-1:0][Segments-1:0][RawWidth-1:0] slopes;
  logic [Kinds-1:0][Columns-1:0][Segments-1:0][CalWidth-1:0] offsets;

  always_comb begin
    for (int kind = 0; kind < Kinds; kind++) begin
      for (int column = 0; column < Columns; column++) begin
        breakpoints[kind][column] = table_q[raw.tag.bank][kind][column].breakpoints;
        slopes[kind][column] =
            (table_q[1][kind][column].slopes & {CfgDataWidth{tag_q[0].bank}}) |
            (table_q[0][kind][column].slopes & {CfgDataWidth{other_bank_q[0]}});
        offsets[kind][column] =
            ({table_q[1][kind][column].offsets_high, table_q[1][kind][column].offsets_low} &
             {(2 * CfgDataWidth) {tag_q[1].bank}}) |
            ({table_q[0][kind][column].offsets_high, table_q[0][kind][column].offsets_low} &
             {(2 * CfgDataWidth) {other_bank_q[1]}});
      end
    end
  end

  // Per tower and kind
  raw_t            [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] raw_value;
  segment_select_t [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] segment;
  raw_t            [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] delta;
  segment_select_t [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] segment_q;
  raw_t            [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] delta_q;
  logic            [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] raw_max_q;
  raw_t            [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] slope;
  segment_select_t [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] segment_late_q;
  product_t        [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] product_q;
  logic            [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] raw_max_late_q;
  cal_t            [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] offset;
  cal_wide_t       [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] sum;
  cal_tower_t      [RowsPerGroup-1:0][Columns-1:0]            tower_q;

  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        raw_value[row][column][KindEcal] = raw.tower[row][column].ecal;
        raw_value[row][column][KindHcal] = raw.tower[row][column].hcal;
      end
    end
  end

  // Stage 1: segment select
  // The breakpoints are tested in order, so unsorted breakpoints still pick one segment and the
  // difference to its breakpoint is never negative. The segment is kept one-hot.
  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        for (int kind = 0; kind < Kinds; kind++) begin
          logic [Breakpoints-1:0] below;
          logic [Breakpoints-1:0][RawWidth-1:0] difference;
          raw_t value;
          value = raw_value[row][column][kind];
          for (int point = 0; point < Breakpoints; point++) begin
            below[point] = value < breakpoints[kind][column][point];
            difference[point] = value - breakpoints[kind][column][point];
          end
          segment[row][column][kind] = {
            below == '0, below[1:0] == '0 && below[2], below[1:0] == 2'b10, below[0]
          };
          delta[row][column][kind] = value & {RawWidth{segment[row][column][kind][0]}};
          for (int point = 0; point < Breakpoints; point++) begin
            delta[row][column][kind] |= difference[point] &
                {RawWidth{segment[row][column][kind][point+1]}};
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    segment_q <= segment;
    delta_q   <= delta;
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        for (int kind = 0; kind < Kinds; kind++) begin
          raw_max_q[row][column][kind] <= raw_value[row][column][kind] == '1;
        end
      end
    end
  end

  // Stage 2: slope multiply
  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        for (int kind = 0; kind < Kinds; kind++) begin
          slope[row][column][kind] = '0;
          for (int index = 0; index < Segments; index++) begin
            slope[row][column][kind] |= slopes[kind][column][index] &
                {RawWidth{segment_q[row][column][kind][index]}};
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        for (int kind = 0; kind < Kinds; kind++) begin
          product_q[row][column][kind] <= slope[row][column][kind] * delta_q[row][column][kind];
        end
      end
    end
    segment_late_q <= segment_q;
    raw_max_late_q <= raw_max_q;
  end

  // Stage 3: offset add and clamp
  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        for (int kind = 0; kind < Kinds; kind++) begin
          offset[row][column][kind] = '0;
          for (int index = 0; index < Segments; index++) begin
            offset[row][column][kind] |= offsets[kind][column][index] &
                {CalWidth{segment_late_q[row][column][kind][index]}};
          end
          sum[row][column][kind] = cal_wide_t'(offset[row][column][kind]) +
              cal_wide_t'(product_q[row][column][kind]);
        end
      end
    end
  end

  function automatic cal_t clamp(cal_wide_t value);
    return value[CalWidth] ? '1 : value[CalWidth-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        tower_q[row][column].ecal <= clamp(sum[row][column][KindEcal]);
        tower_q[row][column].hcal <= clamp(sum[row][column][KindHcal]);
        tower_q[row][column].ecal_sat <= raw_max_late_q[row][column][KindEcal] ||
            sum[row][column][KindEcal][CalWidth];
        tower_q[row][column].hcal_sat <= raw_max_late_q[row][column][KindHcal] ||
            sum[row][column][KindHcal][CalWidth];
      end
    end
  end

  assign tower.tag   = tag_q[CalStages-1];
  assign tower.tower = tower_q;

endmodule
