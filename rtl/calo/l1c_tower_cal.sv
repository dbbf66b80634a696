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

  typedef logic [RawWidth-1:0] raw_t;
  typedef logic [CalWidth-1:0] cal_t;
  typedef logic [CalWidth:0] cal_wide_t;
  typedef logic [2*RawWidth-1:0] product_t;

  // One column's calibration words
  typedef struct packed {
    logic [BreakpointWordWidth-1:0] breakpoints;
    logic [CfgDataWidth-1:0]        offsets_high;
    logic [CfgDataWidth-1:0]        offsets_low;
    logic [CfgDataWidth-1:0]        slopes;
  } cal_table_t;

  localparam cal_table_t CalIdentity = '{
      breakpoints: 24'hC0_8040,
      offsets_high: 32'h6000_4000,
      offsets_low: 32'h2000_0000,
      slopes: 32'h8080_8080
  };

  // Segment parameters after the first stage
  typedef struct packed {
    raw_t slope;
    cal_t offset;
    raw_t delta;
    logic raw_max;
  } segment_t;

  typedef struct packed {
    product_t increment;
    cal_t     offset;
    logic     raw_max;
  } scaled_t;

  cal_table_t [       Banks-1:0][Kinds-1:0][Columns-1:0] table_q;

  // Decode the register access
  logic                                                  cal_hit;
  logic                                                  column_mapped;
  logic                                                  cal_kind;
  logic       [  ColumnBits-1:0]                         cal_column;
  logic       [    WordBits-1:0]                         cal_word;
  logic       [CfgDataWidth-1:0]                         read_word;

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

  // Select the word to read
  always_comb begin
    cal_table_t entry;
    entry = table_q[cfg.bank][cal_kind][cal_column];
    case (cal_word)
      2'd0: read_word = entry.slopes;
      2'd1: read_word = entry.offsets_low;
      2'd2: read_word = entry.offsets_high;
      default: read_word = {{(CfgDataWidth - BreakpointWordWidth) {1'b0}}, entry.breakpoints};
    endcase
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

  // Write one word of the addressed bank
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < Banks; bank++) begin
        for (int kind = 0; kind < Kinds; kind++) begin
          for (int column = 0; column < Columns; column++) begin
            table_q[bank][kind][column] <= CalIdentity;
          end
        end
      end
    end else if (cfg.valid && cfg.write && cal_hit) begin
      case (cal_word)
        2'd0: table_q[cfg.bank][cal_kind][cal_column].slopes <= cfg.wdata;
        2'd1: table_q[cfg.bank][cal_kind][cal_column].offsets_low <= cfg.wdata;
        2'd2: table_q[cfg.bank][cal_kind][cal_column].offsets_high <= cfg.wdata;
        default:
        table_q[cfg.bank][cal_kind][cal_column].breakpoints <= cfg.wdata[BreakpointWordWidth-1:0];
      endcase
    end
  end

  // Find the segment and its parameters
  // The breakpoints are tested in order, so unsorted breakpoints still pick one segment and the
  // difference to its breakpoint is never negative.
  function automatic segment_t find_segment(raw_t value, cal_table_t entry);
    logic        [Segments-1:0][RawWidth-1:0] slope;
    logic        [Segments-1:0][CalWidth-1:0] offset;
    logic        [Segments-1:0][RawWidth-1:0] base;
    segment_t                                 result;
    int unsigned                              index;
    slope  = entry.slopes;
    offset = {entry.offsets_high, entry.offsets_low};
    base   = {entry.breakpoints, {RawWidth{1'b0}}};
    if (value < base[1]) begin
      index = 0;
    end else if (value < base[2]) begin
      index = 1;
    end else if (value < base[3]) begin
      index = 2;
    end else begin
      index = 3;
    end
    result.slope   = slope[index];
    result.offset  = offset[index];
    result.delta   = value - base[index];
    result.raw_max = value == '1;
    return result;
  endfunction

  function automatic cal_t clamp(cal_wide_t value);
    return value[CalWidth] ? '1 : value[CalWidth-1:0];
  endfunction

  segment_t [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] segment_q;
  scaled_t [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] scaled_q;
  cal_tower_t [RowsPerGroup-1:0][Columns-1:0] tower_q;
  tag_t [CalStages-1:0] tag_q;

  // Stage 1: segment select
  always_ff @(posedge clk_i) begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        segment_q[row][column][KindEcal] <= find_segment(
            raw.tower[row][column].ecal, table_q[raw.tag.bank][KindEcal][column]
        );
        segment_q[row][column][KindHcal] <= find_segment(
            raw.tower[row][column].hcal, table_q[raw.tag.bank][KindHcal][column]
        );
      end
    end
  end

  // Stage 2: slope multiply
  always_ff @(posedge clk_i) begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        for (int kind = 0; kind < Kinds; kind++) begin
          scaled_q[row][column][kind].increment <= segment_q[row][column][kind].slope *
              segment_q[row][column][kind].delta;
          scaled_q[row][column][kind].offset <= segment_q[row][column][kind].offset;
          scaled_q[row][column][kind].raw_max <= segment_q[row][column][kind].raw_max;
        end
      end
    end
  end

  // Stage 3: offset add and clamp
  cal_wide_t [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] sum;

  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        for (int kind = 0; kind < Kinds; kind++) begin
          sum[row][column][kind] = cal_wide_t'(scaled_q[row][column][kind].offset) +
              cal_wide_t'(scaled_q[row][column][kind].increment);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        tower_q[row][column].ecal <= clamp(sum[row][column][KindEcal]);
        tower_q[row][column].hcal <= clamp(sum[row][column][KindHcal]);
        tower_q[row][column].ecal_sat <= scaled_q[row][column][KindEcal].raw_max ||
            sum[row][column][KindEcal][CalWidth];
        tower_q[row][column].hcal_sat <= scaled_q[row][column][KindHcal].raw_max ||
            sum[row][column][KindHcal][CalWidth];
      end
    end
  end

  // Tag delay
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[CalStages-2:0], raw.tag};
    end
  end

  assign tower.tag   = tag_q[CalStages-1];
  assign tower.tower = tower_q;

endmodule
