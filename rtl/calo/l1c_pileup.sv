// Pileup density

module l1c_pileup
  import l1c_pkg::*;
  import l1c_recip_table::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
           l1c_cfg_if.unit                        cfg,
    output logic               [CfgDataWidth-1:0] cfg_rdata_o,
           l1c_tower_if.pileup                    tower,
           l1c_rho_if.source                      rho
);

  localparam int unsigned Banks = 2;
  localparam int unsigned ThresholdWidth = 8;
  localparam logic [ThresholdWidth-1:0] ThresholdReset = 8'd6;
  localparam int unsigned TotalWidth = TowerSumWidth;
  localparam int unsigned ProductWidth = RhoWidth + RecipShift;

  // Row 21 is the first row of group 7, carried by beat 8
  localparam beat_t LastCoreBeat = beat_t'((CoreRowLast / RowsPerGroup) + 1);
  localparam int unsigned LastCoreRow = CoreRowLast % RowsPerGroup;

  typedef logic [RingSumWidth-1:0] ring_sum_t;
  typedef logic [RingCountWidth-1:0] ring_count_t;
  typedef logic [TotalWidth-1:0] total_t;
  typedef logic [RecipWidth-1:0] recip_t;

  // Threshold register in both banks
  logic [Banks-1:0][ThresholdWidth-1:0] threshold_q;
  logic                                 threshold_hit;

  assign threshold_hit = cfg.addr[CfgAddrWidth-1:2] == RegPileupThr[CfgAddrWidth-1:2];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      threshold_q <= {Banks{ThresholdReset}};
    end else if (cfg.valid && cfg.write && threshold_hit) begin
      threshold_q[cfg.bank] <= cfg.wdata[ThresholdWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_rdata_o <= '0;
    end else if (cfg.valid && !cfg.write && threshold_hit) begin
      cfg_rdata_o <= CfgDataWidth'(threshold_q[cfg.bank]);
    end else begin
      cfg_rdata_o <= '0;
    end
  end

  // Carry-save step of three operands
  function automatic logic [1:0][RingSumWidth-1:0] carry_save(ring_sum_t a, ring_sum_t b,
                                                              ring_sum_t c);
    logic [1:0][RingSumWidth-1:0] result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Mark the core rows of the arriving beat
  logic [RowsPerGroup-1:0] core_row;
  total_t [Columns-1:0][RowsPerGroup-1:0] total;
  logic [Columns-1:0][RowsPerGroup-1:0] below;
  logic [ThresholdWidth-1:0] threshold;

  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      int chip_row;
      chip_row = RowsPerGroup * (int'(tower.tag.beat) - 1) + row;
      core_row[row] = tower.tag.valid && chip_row >= int'(CoreRowFirst) &&
          chip_row <= int'(CoreRowLast);
    end
  end

  // Compare every tower with the threshold
  assign threshold = threshold_q[tower.tag.bank];

  always_comb begin
    for (int column = 0; column < Columns; column++) begin
      for (int row = 0; row < RowsPerGroup; row++) begin
        total[column][row] = total_t'(tower.tower[row][column].ecal) +
            total_t'(tower.tower[row][column].hcal);
        below[column][row] = total[column][row][TotalWidth-1:CalFraction] <
            (TotalWidth - CalFraction)'(threshold);
      end
    end
  end

  // Stage P: towers under threshold
  total_t [Columns-1:0][RowsPerGroup-1:0] low_q;
  logic [Columns-1:0][RowsPerGroup-1:0] counted_q;
  logic clear_q;

  always_ff @(posedge clk_i) begin
    for (int column = 0; column < Columns; column++) begin
      for (int row = 0; row < RowsPerGroup; row++) begin
        counted_q[column][row] <= core_row[row] && below[column][row];
        low_q[column][row] <= (core_row[row] && below[column][row]) ? total[column][row] : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_q <= 1'b1;
    end else begin
      clear_q <= !tower.tag.valid || tower.tag.beat <= beat_t'(1);
    end
  end

  // Stage Q: ring accumulation
  // Row 21 arrives in the cycle that must already produce the final sum, so the sum with it
  // and the sum without it are both formed in carry-save form and its threshold test selects.
  ring_sum_t   [Columns-1:0] sum_q;
  ring_count_t [Columns-1:0] count_q;
  ring_sum_t   [Columns-1:0] sum_base;
  ring_sum_t   [Columns-1:0] sum_last;
  ring_count_t [Columns-1:0] count_base;

  always_comb begin
    for (int column = 0; column < Columns; column++) begin
      logic [1:0][RingSumWidth-1:0] first, second, third, base, last;
      ring_sum_t previous;
      previous = clear_q ? '0 : sum_q[column];
      first = carry_save(previous, ring_sum_t'(low_q[column][0]), ring_sum_t'(low_q[column][1]));
      second = carry_save(
        ring_sum_t'(low_q[column][2]),
        ring_sum_t'(tower.tower[LastCoreRow][column].ecal),
        ring_sum_t'(tower.tower[LastCoreRow][column].hcal)
      );
      base = carry_save(first[0], first[1], ring_sum_t'(low_q[column][2]));
      third = carry_save(first[0], first[1], second[0]);
      last = carry_save(third[0], third[1], second[1]);
      sum_base[column] = base[0] + base[1];
      sum_last[column] = last[0] + last[1];
      count_base[column] = (clear_q ? '0 : count_q[column]) +
          ring_count_t'(counted_q[column][0]) + ring_count_t'(counted_q[column][1]) +
          ring_count_t'(counted_q[column][2]);
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q   <= sum_base;
    count_q <= count_base;
  end

  // Final sum and reciprocal, registered with the beat carrying row 21
  logic final_beat;
  ring_sum_t [Columns-1:0] final_sum_q;
  recip_t [Columns-1:0] final_recip_q;
  logic final_valid_q;
  serial_t final_serial_q;

  assign final_beat = tower.tag.valid && tower.tag.beat == LastCoreBeat;

  always_ff @(posedge clk_i) begin
    if (final_beat) begin
      for (int column = 0; column < Columns; column++) begin
        if (below[column][LastCoreRow]) begin
          final_sum_q[column]   <= sum_last[column];
          final_recip_q[column] <= recip(count_base[column] + ring_count_t'(1));
        end else begin
          final_sum_q[column]   <= sum_base[column];
          final_recip_q[column] <= recip(count_base[column]);
        end
      end
      final_serial_q <= tower.tag.serial;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      final_valid_q <= 1'b0;
    end else begin
      final_valid_q <= final_beat;
    end
  end

  // Stage B: reciprocal multiply
  // This 20 by 23 multiply is the one stage above the 16 by 16 rule. Both operands come
  // straight from registers and nothing else shares the cycle, because rho is due two cycles
  // after row 21.
  logic [Columns-1:0][RhoWidth-1:0] rho_q;
  logic rho_valid_q;
  serial_t rho_serial_q;

  logic [Columns-1:0][ProductWidth-1:0] product;

  always_comb begin
    for (int column = 0; column < Columns; column++) begin
      product[column] = ProductWidth'(final_sum_q[column]) * ProductWidth'(final_recip_q[column]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (final_valid_q) begin
      for (int column = 0; column < Columns; column++) begin
        rho_q[column] <= RhoWidth'(product[column] >> RecipShift);
      end
      rho_serial_q <= final_serial_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rho_valid_q <= 1'b0;
    end else begin
      rho_valid_q <= final_valid_q;
    end
  end

  assign rho.valid  = rho_valid_q;
  assign rho.serial = rho_serial_q;
  assign rho.rho    = rho_q;

endmodule
