// Tower calibration checker

module l1c_tower_cal_checker
  import l1c_pkg::*;
  import l1c_tower_cal_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input tag_t                                           raw_tag_i,
    input tag_t                                           tower_tag_i,
    input logic                                           cfg_valid_i,
    input logic                                           cfg_write_i,
    input logic           [CfgDataWidth-1:0]              cfg_rdata_i,
    input logic                                           stage_bank_i,
    input logic                                           stage_valid_i,
    input cal_tower_t     [RowsPerGroup-1:0][Columns-1:0] tower_i,
    input logic                                           count_valid_i,
    input serial_t                                        count_serial_i,
    input timing_counts_t                                 counts_i
);

  localparam int unsigned Latency = 3;
  localparam int unsigned CountLatency = $clog2(Parts) + 2;
  localparam int unsigned WarmCycles = Latency + CountLatency;
  localparam beat_t LastBeat = beat_t'(BeatsPerCrossing - 1);
  localparam int unsigned CoreDeposits = CoreRows * CoreColumns;

  // Count cycles out of reset
  logic [3:0] warm_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      warm_q <= '0;
    end else if (warm_q != 4'(WarmCycles)) begin
      warm_q <= warm_q + 4'd1;
    end
  end

  tag_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      warm_q >= 4'(Latency) |-> tower_tag_i == $past(
      raw_tag_i, Latency
  ));

  // No write lands in the bank of a beat that still reads it. The identity load out of reset is
  // left out.
  logic [Parts-1:0][Banks-1:0] part_bank_written;
  logic [Banks-1:0] bank_written;

  for (genvar part = 0; part < Parts; part++) begin : g_part_bank
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      assign part_bank_written[part][bank] =
          |l1c_tower_cal.g_part[part].u_columns.u_table.write_q[bank] ||
          |l1c_tower_cal.g_part[part].u_columns.u_reject.write_q[bank];
    end
  end

  always_comb begin
    bank_written = '0;
    for (int part = 0; part < int'(Parts); part++) begin
      bank_written |= part_bank_written[part];
    end
  end

  write_outside_bank_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> !(raw_tag_i.valid && bank_written[raw_tag_i.bank]) &&
      !(stage_valid_i && bank_written[stage_bank_i]));

  read_data_only_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_rdata_i != '0 |-> $past(
      cfg_valid_i && !cfg_write_i
  ));

  // A rejected deposit leaves as zero and is never saturated
  logic [Parts-1:0][RowsPerGroup-1:0][PartColumns-1:0][Kinds-1:0] part_rejected;
  logic [RowsPerGroup-1:0][Columns-1:0][Kinds-1:0] rejected;
  logic rejected_not_zero;

  for (genvar part = 0; part < Parts; part++) begin : g_part_rejected
    assign part_rejected[part] = l1c_tower_cal.g_part[part].u_columns.rejected_q;
  end

  always_comb begin
    rejected_not_zero = 1'b0;
    for (int row = 0; row < int'(RowsPerGroup); row++) begin
      for (int column = 0; column < int'(Columns); column++) begin
        rejected[row][column] = part_rejected[column/PartColumns][row][column%PartColumns];
        if (rejected[row][column][KindEcal]) begin
          rejected_not_zero |= tower_i[row][column].ecal != '0 || tower_i[row][column].ecal_sat;
        end
        if (rejected[row][column][KindHcal]) begin
          rejected_not_zero |= tower_i[row][column].hcal != '0 || tower_i[row][column].hcal_sat;
        end
      end
    end
  end

  rejected_deposit_zero_and_unsaturated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni, Latency
  ) |-> !rejected_not_zero);

  // Counts once per crossing, a fixed delay after its last beat
  logic count_due;

  assign count_due = tower_tag_i.valid && tower_tag_i.beat == LastBeat;

  count_once_per_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      warm_q == 4'(WarmCycles) |-> count_valid_i == $past(
      count_due, CountLatency
  ));

  count_serial :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_valid_i |-> count_serial_i == $past(
      tower_tag_i.serial, CountLatency
  ));

  count_within_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_valid_i |-> counts_i.flagged_ecal <= TimingCountWidth'(CoreDeposits) &&
      counts_i.flagged_hcal <= TimingCountWidth'(CoreDeposits) &&
      counts_i.rejected_ecal <= counts_i.flagged_ecal &&
      counts_i.rejected_hcal <= counts_i.flagged_hcal);

  deposit_rejected :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      count_valid_i && counts_i.rejected_ecal != '0 && counts_i.rejected_hcal != '0);

  every_core_deposit_flagged :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      count_valid_i && counts_i.flagged_ecal == TimingCountWidth'(CoreDeposits) &&
      counts_i.flagged_hcal == TimingCountWidth'(CoreDeposits));

  // Saturated towers, one and a whole beat
  localparam beat_t LastFullBeat = beat_t'(RowGroups - 1);

  logic [RowsPerGroup-1:0][Columns-1:0] saturated;

  always_comb begin
    for (int row = 0; row < int'(RowsPerGroup); row++) begin
      for (int column = 0; column < int'(Columns); column++) begin
        saturated[row][column] = tower_i[row][column].ecal_sat || tower_i[row][column].hcal_sat;
      end
    end
  end

  tower_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tower_tag_i.valid && |saturated);

  every_tower_of_beat_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      tower_tag_i.valid && tower_tag_i.beat != '0 && tower_tag_i.beat <= LastFullBeat && &saturated);

  // Equal neighbours on either side of the core edge. Beat 2 carries halo row 3 under core row
  // 4, beat 8 carries core row 21 under halo row 22, and every beat has halo column 3 next to
  // core column 4. Equal pileup towers below 5 GeV are ignored.
  localparam int unsigned PlateauFloor = 10 << CalFraction;
  localparam beat_t LowEdgeBeat = beat_t'(2);
  localparam beat_t HighEdgeBeat = beat_t'(RowGroups - 1);
  localparam int unsigned HaloColumn = CoreColumnFirst - 1;

  typedef logic [TowerSumWidth-1:0] total_t;

  total_t [RowsPerGroup-1:0][Columns-1:0] total;
  logic [RowsPerGroup-1:0] row_in_core;
  logic phi_edge_total;
  logic phi_edge_ecal;
  logic eta_edge_total;
  logic eta_edge_ecal;

  function automatic logic equal_pair(logic [TowerSumWidth-1:0] first,
                                      logic [TowerSumWidth-1:0] second);
    return first == second && first >= TowerSumWidth'(PlateauFloor);
  endfunction

  always_comb begin
    for (int row = 0; row < int'(RowsPerGroup); row++) begin
      for (int column = 0; column < int'(Columns); column++) begin
        total[row][column] = total_t'(tower_i[row][column].ecal) +
            total_t'(tower_i[row][column].hcal);
      end
      row_in_core[row] = RowsPerGroup * (int'(tower_tag_i.beat) - 1) + row >= CoreRowFirst &&
          RowsPerGroup * (int'(tower_tag_i.beat) - 1) + row <= CoreRowLast;
    end

    phi_edge_total = 1'b0;
    phi_edge_ecal  = 1'b0;
    for (int column = CoreColumnFirst; column < int'(Columns); column++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        if (column + offset >= 0 && column + offset < int'(Columns)) begin
          if (tower_tag_i.beat == LowEdgeBeat) begin
            phi_edge_total |= equal_pair(total[1][column], total[0][column+offset]);
            phi_edge_ecal |= equal_pair(
                TowerSumWidth'(tower_i[1][column].ecal),
                TowerSumWidth'(tower_i[0][column+offset].ecal)
            );
          end
          if (tower_tag_i.beat == HighEdgeBeat) begin
            phi_edge_total |= equal_pair(total[0][column], total[1][column+offset]);
            phi_edge_ecal |= equal_pair(
                TowerSumWidth'(tower_i[0][column].ecal),
                TowerSumWidth'(tower_i[1][column+offset].ecal)
            );
          end
        end
      end
    end

    eta_edge_total = 1'b0;
    eta_edge_ecal  = 1'b0;
    for (int row = 0; row < int'(RowsPerGroup); row++) begin
      for (int neighbour = 0; neighbour < int'(RowsPerGroup); neighbour++) begin
        if (row_in_core[row] && (neighbour - row <= 1) && (row - neighbour <= 1)) begin
          eta_edge_total |= equal_pair(total[row][CoreColumnFirst], total[neighbour][HaloColumn]);
          eta_edge_ecal |= equal_pair(
              TowerSumWidth'(tower_i[row][CoreColumnFirst].ecal),
              TowerSumWidth'(tower_i[neighbour][HaloColumn].ecal)
          );
        end
      end
    end
  end

  plateau_across_phi_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tower_tag_i.valid && phi_edge_total);

  plateau_across_eta_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tower_tag_i.valid && eta_edge_total);

  eg_plateau_across_phi_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tower_tag_i.valid && phi_edge_ecal);

  eg_plateau_across_eta_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tower_tag_i.valid && eta_edge_ecal);

endmodule

bind l1c_tower_cal l1c_tower_cal_checker u_tower_cal_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .raw_tag_i     (raw.tag),
    .tower_tag_i   (tower.tag),
    .cfg_valid_i   (cfg.valid),
    .cfg_write_i   (cfg.write),
    .cfg_rdata_i   (cfg_rdata_o),
    .stage_bank_i  (tag_q[0].bank),
    .stage_valid_i (tag_q[0].valid),
    .tower_i       (tower.tower),
    .count_valid_i (timing_count.valid),
    .count_serial_i(timing_count.serial),
    .counts_i      (timing_count.counts)
);
