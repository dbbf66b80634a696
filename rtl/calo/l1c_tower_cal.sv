// Tower calibration

module l1c_tower_cal
  import l1c_pkg::*;
  import l1c_tower_cal_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
           l1c_cfg_if.unit                               cfg,
    output logic                      [CfgDataWidth-1:0] cfg_rdata_o,
           l1c_raw_if.sink                               raw,
           l1c_tower_if.source                           tower,
           l1c_timing_count_if.source                    timing_count
);

  localparam int unsigned CalStages = 3;
  localparam int unsigned TreeLevels = $clog2(Parts);
  localparam beat_t LastBeat = beat_t'(BeatsPerCrossing - 1);

  // Delay the tag
  tag_t [CalStages-1:0] tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[CalStages-2:0], raw.tag};
    end
  end

  assign tower.tag = tag_q[CalStages-1];

  // Split the beat by column group
  raw_tower_t    [Parts-1:0][RowsPerGroup-1:0][PartColumns-1:0] part_raw;
  tower_timing_t [Parts-1:0][RowsPerGroup-1:0][PartColumns-1:0] part_out_of_time;
  cal_tower_t    [Parts-1:0][RowsPerGroup-1:0][PartColumns-1:0] part_tower;

  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        part_raw[column/PartColumns][row][column%PartColumns] = raw.tower[row][column];
        part_out_of_time[column/PartColumns][row][column%PartColumns] =
            raw.out_of_time[row][column];
        tower.tower[row][column] = part_tower[column/PartColumns][row][column%PartColumns];
      end
    end
  end

  // Mark the core rows of the leaving beat
  logic [RowsPerGroup-1:0] core_row;

  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      int chip_row;
      chip_row = RowsPerGroup * (int'(tower.tag.beat) - 1) + row;
      core_row[row] = tower.tag.valid && chip_row >= int'(CoreRowFirst) &&
          chip_row <= int'(CoreRowLast);
    end
  end

  // Calibrate each column group
  // Every part registers the access and keeps and reads the tables of its own columns.
  word_t        [Parts-1:0] part_rdata;
  word_t        [Parts-1:0] part_reject_rdata;
  beat_counts_t [Parts-1:0] part_counts;

  for (genvar part = 0; part < Parts; part++) begin : g_part
    l1c_tower_cal_columns #(
        .FirstColumn(part * PartColumns)
    ) u_columns (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .cfg_valid_i   (cfg.valid),
        .cfg_write_i   (cfg.write),
        .cfg_addr_i    (cfg.addr[CfgAddrWidth-1:WordLsb]),
        .cfg_wdata_i   (cfg.wdata),
        .cfg_bank_i    (cfg.bank),
        .cfg_rdata_o   (part_rdata[part]),
        .reject_rdata_o(part_reject_rdata[part]),
        .bank_i        (raw.tag.bank),
        .raw_tower_i   (part_raw[part]),
        .out_of_time_i (part_out_of_time[part]),
        .core_row_i    (core_row),
        .tower_o       (part_tower[part]),
        .counts_o      (part_counts[part])
    );
  end

  // Merge the groups' read words
  always_comb begin
    cfg_rdata_o = '0;
    for (int part = 0; part < Parts; part++) begin
      cfg_rdata_o |= part_rdata[part] | part_reject_rdata[part];
    end
  end

  // Sum the groups' counts in a register tree
  // The groups are the leaves of a binary heap. Their number must stay a power of two, so every
  // group is the same number of registers from the root.
  if (Parts < 2 || Parts != (1 << TreeLevels)) begin : g_tree_check
    $error("l1c_tower_cal: the count tree needs a power of two column groups, not %0d", Parts);
  end

  beat_counts_t [2*Parts-1:1] node;
  beat_counts_t [  Parts-1:1] node_q;

  function automatic beat_counts_t add_counts(beat_counts_t left, beat_counts_t right);
    return
    '{
        rejected_hcal: left.rejected_hcal + right.rejected_hcal,
        rejected_ecal: left.rejected_ecal + right.rejected_ecal,
        flagged_hcal: left.flagged_hcal + right.flagged_hcal,
        flagged_ecal: left.flagged_ecal + right.flagged_ecal
    }
    ;
  endfunction

  always_comb begin
    for (int index = 1; index < Parts; index++) begin
      node[index] = node_q[index];
    end
    for (int part = 0; part < Parts; part++) begin
      node[Parts+part] = part_counts[part];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 1; index < Parts; index++) begin
      node_q[index] <= add_counts(node[2*index], node[2*index+1]);
    end
  end

  // Delay the beat beside the counts
  typedef struct packed {
    logic    valid;
    beat_t   beat;
    serial_t serial;
  } count_tag_t;

  count_tag_t [TreeLevels:0] count_tag_q;
  count_tag_t                count_tag;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_tag_q <= '0;
    end else begin
      count_tag_q[0] <= '{
          valid: tower.tag.valid,
          beat: tower.tag.beat,
          serial: tower.tag.serial
      };
      for (int level = 1; level <= TreeLevels; level++) begin
        count_tag_q[level] <= count_tag_q[level-1];
      end
    end
  end

  assign count_tag = count_tag_q[TreeLevels];

  // Add up the crossing
  // The header beat carries no core row, so its sum restarts the count.
  timing_counts_t total_q;
  logic           total_valid_q;
  serial_t        total_serial_q;

  function automatic timing_counts_t add_beat(timing_counts_t total, beat_counts_t counts);
    return
    '{
        rejected_hcal: total.rejected_hcal + timing_count_t'(counts.rejected_hcal),
        rejected_ecal: total.rejected_ecal + timing_count_t'(counts.rejected_ecal),
        flagged_hcal: total.flagged_hcal + timing_count_t'(counts.flagged_hcal),
        flagged_ecal: total.flagged_ecal + timing_count_t'(counts.flagged_ecal)
    }
    ;
  endfunction

  always_ff @(posedge clk_i) begin
    if (count_tag.valid) begin
      total_q <= add_beat(count_tag.beat == '0 ? '0 : total_q, node[1]);
    end
    total_serial_q <= count_tag.serial;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      total_valid_q <= 1'b0;
    end else begin
      total_valid_q <= count_tag.valid && count_tag.beat == LastBeat;
    end
  end

  assign timing_count.valid  = total_valid_q;
  assign timing_count.serial = total_serial_q;
  assign timing_count.counts = total_q;

endmodule
