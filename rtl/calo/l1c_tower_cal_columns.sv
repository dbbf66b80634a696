// Tower calibration of a column group

module l1c_tower_cal_columns
  import l1c_pkg::*;
  import l1c_tower_cal_pkg::*;
#(
    parameter int unsigned FirstColumn = 0
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              cfg_valid_i,
    input  logic                                              cfg_write_i,
    input  address_t                                          cfg_addr_i,
    input  word_t                                             cfg_wdata_i,
    input  logic                                              cfg_bank_i,
    output word_t                                             cfg_rdata_o,
    output word_t                                             reject_rdata_o,
    input  logic                                              bank_i,
    input  raw_tower_t    [RowsPerGroup-1:0][PartColumns-1:0] raw_tower_i,
    input  tower_timing_t [RowsPerGroup-1:0][PartColumns-1:0] out_of_time_i,
    input  logic          [RowsPerGroup-1:0]                  core_row_i,
    output cal_tower_t    [RowsPerGroup-1:0][PartColumns-1:0] tower_o,
    output beat_counts_t                                      counts_o
);

  localparam int unsigned BankStages = 2;

  typedef logic [RawWidth-1:0] raw_t;
  typedef logic [CalWidth-1:0] cal_t;
  typedef logic [CalWidth:0] cal_wide_t;
  typedef logic [2*RawWidth-1:0] product_t;
  typedef logic [Segments-1:0] segment_select_t;

  // Tables of the group's columns
  cal_table_t [Banks-1:0][Kinds-1:0][PartColumns-1:0] table_q;

  l1c_tower_cal_table #(
      .FirstColumn(FirstColumn)
  ) u_table (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_valid_i(cfg_valid_i),
      .cfg_write_i(cfg_write_i),
      .cfg_addr_i (cfg_addr_i),
      .cfg_wdata_i(cfg_wdata_i),
      .cfg_bank_i (cfg_bank_i),
      .cfg_rdata_o(cfg_rdata_o),
      .table_o    (table_q)
  );

  // Rejection settings of the group's columns
  reject_table_t [Banks-1:0] reject_table;

  l1c_tower_cal_reject #(
      .FirstColumn(FirstColumn)
  ) u_reject (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_valid_i(cfg_valid_i),
      .cfg_write_i(cfg_write_i),
      .cfg_addr_i (cfg_addr_i),
      .cfg_wdata_i(cfg_wdata_i),
      .cfg_bank_i (cfg_bank_i),
      .cfg_rdata_o(reject_rdata_o),
      .reject_o   (reject_table)
  );

  // Delay the bank in both polarities
  // Each stage reads its own fields of the bank. The bank in use is never written, because
  // every write goes to the shadow bank and the switch waits for the pipeline to drain.
  logic [BankStages-1:0] bank_q;
  logic [BankStages-1:0] other_bank_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bank_q       <= '0;
      other_bank_q <= '1;
    end else begin
      bank_q       <= {bank_q[BankStages-2:0], bank_i};
      other_bank_q <= {other_bank_q[BankStages-2:0], !bank_i};
    end
  end

  // Select the bank of each stage
  logic [Kinds-1:0][PartColumns-1:0][Breakpoints-1:0][RawWidth-1:0] breakpoints;
  logic [Kinds-1:0][PartColumns-1:0][Segments-1:0][RawWidth-1:0] slopes;
  logic [Kinds-1:0][PartColumns-1:0][Segments-1:0][CalWidth-1:0] offsets;

  always_comb begin
    for (int kind = 0; kind < Kinds; kind++) begin
      for (int column = 0; column < PartColumns; column++) begin
        breakpoints[kind][column] = table_q[bank_i][kind][column].breakpoints;
        slopes[kind][column] =
            (table_q[1][kind][column].slopes & {CfgDataWidth{bank_q[0]}}) |
            (table_q[0][kind][column].slopes & {CfgDataWidth{other_bank_q[0]}});
        offsets[kind][column] =
            ({table_q[1][kind][column].offsets_high, table_q[1][kind][column].offsets_low} &
             {(2 * CfgDataWidth) {bank_q[1]}}) |
            ({table_q[0][kind][column].offsets_high, table_q[0][kind][column].offsets_low} &
             {(2 * CfgDataWidth) {other_bank_q[1]}});
      end
    end
  end

  // Per tower and kind
  raw_t            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] raw_value;
  segment_select_t [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] segment;
  raw_t            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] delta;
  segment_select_t [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] segment_q;
  raw_t            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] delta_q;
  logic            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] raw_max_q;
  raw_t            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] slope;
  segment_select_t [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] segment_late_q;
  product_t        [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] product_q;
  logic            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] raw_max_late_q;
  cal_t            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] offset;
  cal_wide_t       [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] sum;
  cal_tower_t      [RowsPerGroup-1:0][PartColumns-1:0]            tower_q;
  logic            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] timing;
  logic            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] rejectable;
  logic            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] flagged_q;
  logic            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] reject_q;
  logic            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] flagged_late_q;
  logic            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] reject_late_q;
  logic            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] flagged_out_q;
  logic            [RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] rejected_q;

  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < PartColumns; column++) begin
        raw_value[row][column][KindEcal] = raw_tower_i[row][column].ecal;
        raw_value[row][column][KindHcal] = raw_tower_i[row][column].hcal;
        timing[row][column][KindEcal] = out_of_time_i[row][column].ecal;
        timing[row][column][KindHcal] = out_of_time_i[row][column].hcal;
      end
    end
  end

  // Stage 1: segment select
  // The breakpoints are tested in order, so unsorted breakpoints still pick one segment and the
  // difference to its breakpoint is never negative. The segment is kept one-hot.
  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < PartColumns; column++) begin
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

  // Test the rejection beside the segment select
  // A raw 255 is saturated and never rejected. A clamp is known only in stage 3, where it
  // overrides the rejection.
  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < PartColumns; column++) begin
        for (int kind = 0; kind < Kinds; kind++) begin
          rejectable[row][column][kind] = timing[row][column][kind] &&
              reject_table[bank_i].mask[kind][column] &&
              raw_value[row][column][kind] <= reject_table[bank_i].ceiling[kind] &&
              raw_value[row][column][kind] != '1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    segment_q <= segment;
    delta_q   <= delta;
    flagged_q <= timing;
    reject_q  <= rejectable;
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < PartColumns; column++) begin
        for (int kind = 0; kind < Kinds; kind++) begin
          raw_max_q[row][column][kind] <= raw_value[row][column][kind] == '1;
        end
      end
    end
  end

  // Stage 2: slope multiply
  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < PartColumns; column++) begin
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
      for (int column = 0; column < PartColumns; column++) begin
        for (int kind = 0; kind < Kinds; kind++) begin
          product_q[row][column][kind] <= slope[row][column][kind] * delta_q[row][column][kind];
        end
      end
    end
    segment_late_q <= segment_q;
    raw_max_late_q <= raw_max_q;
    flagged_late_q <= flagged_q;
    reject_late_q  <= reject_q;
  end

  // Stage 3: offset add and clamp
  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < PartColumns; column++) begin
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

  // Clamp, or zero a rejected deposit
  // The gate sits on the low bits only, so the carry still selects the clamp as before.
  function automatic cal_t clamp(cal_wide_t value, logic reject);
    return value[CalWidth] ? '1 : value[CalWidth-1:0] & {CalWidth{!reject}};
  endfunction

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < PartColumns; column++) begin
        tower_q[row][column].ecal <= clamp(
            sum[row][column][KindEcal], reject_late_q[row][column][KindEcal]
        );
        tower_q[row][column].hcal <= clamp(
            sum[row][column][KindHcal], reject_late_q[row][column][KindHcal]
        );
        tower_q[row][column].ecal_sat <= raw_max_late_q[row][column][KindEcal] ||
            sum[row][column][KindEcal][CalWidth];
        tower_q[row][column].hcal_sat <= raw_max_late_q[row][column][KindHcal] ||
            sum[row][column][KindHcal][CalWidth];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    flagged_out_q <= flagged_late_q;
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < PartColumns; column++) begin
        for (int kind = 0; kind < Kinds; kind++) begin
          rejected_q[row][column][kind] <=
              reject_late_q[row][column][kind] && !sum[row][column][kind][CalWidth];
        end
      end
    end
  end

  assign tower_o = tower_q;

  // Count the core deposits of the beat
  beat_counts_t counts;
  beat_counts_t counts_q;

  always_comb begin
    counts = '0;
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < PartColumns; column++) begin
        if (int'(FirstColumn) + column >= int'(CoreColumnFirst) && core_row_i[row]) begin
          counts.flagged_ecal += beat_count_t'(flagged_out_q[row][column][KindEcal]);
          counts.flagged_hcal += beat_count_t'(flagged_out_q[row][column][KindHcal]);
          counts.rejected_ecal += beat_count_t'(rejected_q[row][column][KindEcal]);
          counts.rejected_hcal += beat_count_t'(rejected_q[row][column][KindHcal]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    counts_q <= counts;
  end

  assign counts_o = counts_q;

endmodule
