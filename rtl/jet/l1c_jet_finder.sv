// Jet finder

module l1c_jet_finder
  import l1c_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
           l1c_cfg_if.unit                           cfg,
    output logic                  [CfgDataWidth-1:0] cfg_rdata_o,
           l1c_site_if.jet                           site,
           l1c_rho_if.sink                           rho,
           l1c_jet_cand_if.source                    cand
);

  localparam int unsigned Banks = 2;
  localparam int unsigned SeedThrWidth = 8;
  localparam logic [SeedThrWidth-1:0] SeedThrReset = 8'd10;
  localparam logic [JetScaleWidth-1:0] JetScaleReset = 10'd256;
  localparam int unsigned ByteBits = 2;
  localparam int unsigned ScaleIndexWidth = 5;
  localparam int unsigned ScaleBlockLsb = ByteBits + ScaleIndexWidth;
  localparam logic [CfgAddrWidth-1:ByteBits] MirrorBit = RegMirrorOffset[CfgAddrWidth-1:ByteBits];

  localparam int unsigned BinColumns = 5;
  localparam int unsigned PositionWidth = CorePositionWidth;
  localparam int unsigned BandWidth = 2;
  localparam int unsigned SiteBeats = 16;
  localparam beat_t RhoReadBeat = 4'd8;
  localparam beat_t LastSiteBeat = 4'd9;

  localparam int unsigned RhoStoreBits = 1;
  localparam int unsigned RhoReach = 4;
  localparam int unsigned PaddedColumns = Columns + RhoReach;
  localparam int unsigned RhoTriples = PaddedColumns - 2;
  localparam int unsigned RhoTripleWidth = RhoWidth + 2;
  localparam int unsigned RhoSumWidth = RhoWidth + 4;
  localparam int unsigned ScaledSumWidth = Sum9Width + 2;
  localparam int unsigned DifferenceWidth = ScaledSumWidth + 1;
  localparam int unsigned ProductWidth = ScaledSumWidth + JetScaleWidth;
  localparam int unsigned RoundShift = 17;
  localparam int unsigned RoundedWidth = ProductWidth + 1 - RoundShift;
  localparam logic [ProductWidth:0] RoundHalf = (ProductWidth + 1)'(1) << (RoundShift - 1);

  typedef int unsigned bin_table_t[JetBins];
  typedef int unsigned band_table_t[JetBands];

  // Cut the core into 5 x 5 blocks, the last band and bin end at the core edge
  function automatic bin_table_t make_bin_first_column();
    bin_table_t table_out;
    for (int bin = 0; bin < int'(JetBins); bin++) begin
      table_out[bin] = CoreColumnFirst + JetBlock * bin;
    end
    return table_out;
  endfunction

  function automatic bin_table_t make_bin_width();
    bin_table_t table_out;
    for (int bin = 0; bin < int'(JetBins); bin++) begin
      table_out[bin] = Columns - (CoreColumnFirst + JetBlock * bin);
      if (table_out[bin] > JetBlock) table_out[bin] = JetBlock;
    end
    return table_out;
  endfunction

  function automatic band_table_t make_band_first_row();
    band_table_t table_out;
    for (int band = 0; band < int'(JetBands); band++) begin
      table_out[band] = CoreRowFirst + JetBlock * band;
    end
    return table_out;
  endfunction

  function automatic band_table_t make_band_last_row();
    band_table_t table_out;
    for (int band = 0; band < int'(JetBands); band++) begin
      table_out[band] = CoreRowFirst + JetBlock * band + JetBlock - 1;
      if (table_out[band] > CoreRowLast) table_out[band] = CoreRowLast;
    end
    return table_out;
  endfunction

  localparam bin_table_t BinFirstColumn = make_bin_first_column();
  localparam bin_table_t BinWidth = make_bin_width();
  localparam band_table_t BandFirstRow = make_band_first_row();
  localparam band_table_t BandLastRow = make_band_last_row();

  // Row of a site offset within a beat
  typedef struct packed {
    logic                     core;
    logic [BandWidth-1:0]     band;
    logic [PositionWidth-1:0] phi;
  } row_info_t;

  typedef row_info_t [SiteBeats-1:0][RowsPerGroup-1:0] row_table_t;

  function automatic row_table_t make_row_table();
    row_table_t table_out;
    int         row;
    table_out = '0;
    for (int beat = 1; beat <= int'(RowGroups); beat++) begin
      for (int offset = 0; offset < int'(RowsPerGroup); offset++) begin
        row = int'(RowsPerGroup) * (beat - 1) - int'(CoreRowFirst) + offset;
        for (int band = 0; band < int'(JetBands); band++) begin
          if (row >= int'(BandFirstRow[band]) && row <= int'(BandLastRow[band])) begin
            table_out[beat][offset].core = 1'b1;
            table_out[beat][offset].band = BandWidth'(band);
            table_out[beat][offset].phi  = PositionWidth'(row - int'(CoreRowFirst));
          end
        end
      end
    end
    return table_out;
  endfunction

  localparam row_table_t RowTable = make_row_table();

  // First beat that carries a row of the band
  function automatic beat_t band_first_beat(int band);
    for (int beat = int'(SiteBeats) - 1; beat >= 0; beat--) begin
      for (int offset = 0; offset < int'(RowsPerGroup); offset++) begin
        if (RowTable[beat][offset].core && int'(RowTable[beat][offset].band) == band &&
            int'(RowTable[beat][offset].phi) + int'(CoreRowFirst) == int'(BandFirstRow[band])) begin
          return beat_t'(beat);
        end
      end
    end
    return '0;
  endfunction

  // Configuration registers
  logic [Banks-1:0][SeedThrWidth-1:0] seed_thr_q;
  logic [Banks-1:0][CoreColumns-1:0][JetScaleWidth-1:0] scale_q;
  logic [CfgAddrWidth-1:ByteBits] reg_word;
  logic reg_mirror;
  logic seed_thr_hit;
  logic scale_hit;
  logic [ScaleIndexWidth-1:0] scale_index;

  // Seed test
  row_info_t [RowsPerGroup-1:0] row_info;
  logic [SeedThrWidth-1:0] seed_thr;
  logic [TowerSumWidth-1:0] seed_level;
  logic [SitesPerBeat-1:0] seed;

  // Slot hold
  logic [JetSlots-1:0][RowsPerGroup-1:0][BinColumns-1:0] slot_hit;
  logic [JetSlots-1:0] slot_restart;
  logic [JetSlots-1:0] slot_load;
  logic [JetSlots-1:0] slot_found;
  logic [JetSlots-1:0][Sum9Width-1:0] slot_t9_new;
  logic [JetSlots-1:0] slot_sat_new;
  logic [JetSlots-1:0][PositionWidth-1:0] slot_phi_new;
  logic [JetSlots-1:0][PositionWidth-1:0] slot_eta_new;
  logic [JetSlots-1:0][BinColumns-1:0] slot_column_new;
  logic [JetSlots-1:0] slot_valid_q;
  logic [JetSlots-1:0][Sum9Width-1:0] slot_t9_q;
  logic [JetSlots-1:0] slot_sat_q;
  logic [JetSlots-1:0][PositionWidth-1:0] slot_phi_q;
  logic [JetSlots-1:0][PositionWidth-1:0] slot_eta_q;
  logic [JetSlots-1:0][BinColumns-1:0] slot_column_q;

  // Rho store and column sums
  logic [Columns-1:0][RhoWidth-1:0] rho_stored;
  logic rho_read;
  // A miss is a fault that the store's checker reports, so the hit feeds no logic
  /* verilator lint_off UNUSEDSIGNAL */
  logic rho_read_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PaddedColumns-1:0][RhoWidth-1:0] rho_padded;
  logic [RhoTriples-1:0][RhoTripleWidth-1:0] rho_triple_q;
  logic [CoreColumns-1:0][RhoSumWidth-1:0] rho_sum_q;

  // Crossing control along the pipeline
  logic done_q;
  logic subtract_valid_q;
  logic product_valid_q;
  serial_t done_serial_q;
  serial_t subtract_serial_q;
  serial_t product_serial_q;
  crossing_t done_crossing_q;
  crossing_t subtract_crossing_q;
  crossing_t product_crossing_q;
  logic done_bank_q;

  // Subtraction, calibration and rounding
  logic [JetSlots-1:0][RhoSumWidth-1:0] rho_pick;
  logic [JetSlots-1:0][JetScaleWidth-1:0] scale_pick;
  logic [JetSlots-1:0][DifferenceWidth-1:0] difference;
  logic [JetSlots-1:0][ScaledSumWidth-1:0] subtracted_q;
  logic [JetSlots-1:0][JetScaleWidth-1:0] subtract_scale_q;
  logic [JetSlots-1:0] subtract_seed_q;
  logic [JetSlots-1:0] subtract_sat_q;
  logic [JetSlots-1:0][PositionWidth-1:0] subtract_phi_q;
  logic [JetSlots-1:0][PositionWidth-1:0] subtract_eta_q;
  logic [JetSlots-1:0][ProductWidth-1:0] product_q;
  logic [JetSlots-1:0] product_seed_q;
  logic [JetSlots-1:0] product_sat_q;
  logic [JetSlots-1:0][PositionWidth-1:0] product_phi_q;
  logic [JetSlots-1:0][PositionWidth-1:0] product_eta_q;
  logic [JetSlots-1:0][EtWidth-1:0] calibrated_et;
  jet_cand_t [JetSlots-1:0] cand_q;
  logic cand_valid_q;
  serial_t cand_serial_q;
  crossing_t cand_crossing_q;

  // Decode register addresses, mirror reads included
  assign reg_mirror = (cfg.addr[CfgAddrWidth-1:ByteBits] & MirrorBit) != '0;
  assign reg_word = cfg.addr[CfgAddrWidth-1:ByteBits] & ~MirrorBit;
  assign seed_thr_hit = reg_word == RegJetSeedThr[CfgAddrWidth-1:ByteBits];
  assign scale_index = reg_word[ScaleBlockLsb-1:ByteBits];
  assign scale_hit = reg_word[CfgAddrWidth-1:ScaleBlockLsb] == RegJetScale[CfgAddrWidth-1:ScaleBlockLsb] &&
      scale_index < ScaleIndexWidth'(CoreColumns);

  // Write both banks
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seed_thr_q <= {Banks{SeedThrReset}};
      scale_q <= {(Banks * CoreColumns) {JetScaleReset}};
    end else if (cfg.valid && cfg.write && !reg_mirror) begin
      if (seed_thr_hit) begin
        seed_thr_q[cfg.bank] <= cfg.wdata[SeedThrWidth-1:0];
      end
      if (scale_hit) begin
        scale_q[cfg.bank][scale_index] <= cfg.wdata[JetScaleWidth-1:0];
      end
    end
  end

  // Return read data one cycle after the request
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_rdata_o <= '0;
    end else begin
      cfg_rdata_o <= '0;
      if (cfg.valid && !cfg.write) begin
        if (seed_thr_hit) begin
          cfg_rdata_o <= CfgDataWidth'(seed_thr_q[cfg.bank]);
        end else if (scale_hit) begin
          cfg_rdata_o <= CfgDataWidth'(scale_q[cfg.bank][scale_index]);
        end
      end
    end
  end

  // Look up the rows of this beat
  assign row_info = RowTable[site.tag.beat];

  // Pick the seed level of the crossing's bank
  always_comb begin
    seed_thr = seed_thr_q[site.tag.bank];
    if (seed_thr == '0) begin
      seed_thr = SeedThrWidth'(1);
    end
    seed_level = TowerSumWidth'(seed_thr) << CalFraction;
  end

  // Test every site
  for (genvar s = 0; s < SitesPerBeat; s++) begin : g_seed
    localparam int unsigned Offset = s / CoreColumns;
    assign seed[s] = site.tag.valid && row_info[Offset].core &&
        site.t_centre[s] > site.t9_max_strict[s] &&
        site.t_centre[s] >= site.t9_max_loose[s] &&
        site.t_centre[s] >= seed_level;
  end

  // Collect seeds into their slots
  for (genvar band = 0; band < JetBands; band++) begin : g_band
    for (genvar bin = 0; bin < JetBins; bin++) begin : g_bin
      localparam int unsigned Slot = band * JetBins + bin;
      localparam int unsigned FirstSite = BinFirstColumn[bin] - CoreColumnFirst;

      always_comb begin
        slot_hit[Slot] = '0;
        for (int offset = 0; offset < RowsPerGroup; offset++) begin
          for (int column = 0; column < BinWidth[bin]; column++) begin
            slot_hit[Slot][offset][column] = seed[offset*CoreColumns+FirstSite+column] &&
                row_info[offset].band == BandWidth'(band);
          end
        end
      end

      always_comb begin
        slot_found[Slot] = |slot_hit[Slot];
        slot_t9_new[Slot] = '0;
        slot_sat_new[Slot] = 1'b0;
        slot_phi_new[Slot] = '0;
        slot_eta_new[Slot] = '0;
        slot_column_new[Slot] = '0;
        for (int offset = 0; offset < RowsPerGroup; offset++) begin
          for (int column = 0; column < BinWidth[bin]; column++) begin
            if (slot_hit[Slot][offset][column]) begin
              slot_t9_new[Slot] |= site.t_9x9[offset*CoreColumns+FirstSite+column];
              slot_sat_new[Slot] |= site.t9_sat[offset*CoreColumns+FirstSite+column];
              slot_phi_new[Slot] |= row_info[offset].phi;
              slot_eta_new[Slot] |= PositionWidth'(FirstSite + column);
              slot_column_new[Slot][column] = 1'b1;
            end
          end
        end
      end

      assign slot_restart[Slot] = site.tag.valid && site.tag.beat == band_first_beat(band);
      assign slot_load[Slot] = slot_restart[Slot] || slot_found[Slot];
    end
  end

  // Hold slots until the last beat
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      for (int slot = 0; slot < JetSlots; slot++) begin
        if (slot_load[slot]) begin
          slot_valid_q[slot] <= slot_found[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < JetSlots; slot++) begin
      if (slot_load[slot]) begin
        slot_t9_q[slot] <= slot_t9_new[slot];
        slot_sat_q[slot] <= slot_sat_new[slot];
        slot_phi_q[slot] <= slot_phi_new[slot];
        slot_eta_q[slot] <= slot_eta_new[slot];
        slot_column_q[slot] <= slot_column_new[slot];
      end
    end
  end

  // Store rho by serial, read it with beat 8, a cycle after it is due
  assign rho_read = site.tag.valid && site.tag.beat == RhoReadBeat;

  l1c_serial_store #(
      .IndexBits(RhoStoreBits),
      .Width    ($bits(rho_stored))
  ) u_rho_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (rho.valid),
      .write_serial_i(rho.serial),
      .write_data_i  (rho.rho),
      .read_i        (rho_read),
      .read_serial_i (site.tag.serial),
      .read_data_o   (rho_stored),
      .read_hit_o    (rho_read_hit)
  );

  always_comb begin
    rho_padded = '0;
    rho_padded[Columns-1:0] = rho_stored;
  end

  // Sum rho over three columns, then over nine
  always_ff @(posedge clk_i) begin
    for (int first = 0; first < RhoTriples; first++) begin
      rho_triple_q[first] <= RhoTripleWidth'(rho_padded[first]) +
          RhoTripleWidth'(rho_padded[first+1]) + RhoTripleWidth'(rho_padded[first+2]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int column = 0; column < CoreColumns; column++) begin
      rho_sum_q[column] <= RhoSumWidth'(rho_triple_q[column]) +
          RhoSumWidth'(rho_triple_q[column+3]) + RhoSumWidth'(rho_triple_q[column+6]);
    end
  end

  // Step the crossing through the pipeline
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      subtract_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      cand_valid_q <= 1'b0;
    end else begin
      done_q <= site.tag.valid && site.tag.beat == LastSiteBeat;
      subtract_valid_q <= done_q;
      product_valid_q <= subtract_valid_q;
      cand_valid_q <= product_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    done_serial_q <= site.tag.serial;
    done_crossing_q <= site.tag.crossing;
    done_bank_q <= site.tag.bank;
    subtract_serial_q <= done_serial_q;
    subtract_crossing_q <= done_crossing_q;
    product_serial_q <= subtract_serial_q;
    product_crossing_q <= subtract_crossing_q;
    cand_serial_q <= product_serial_q;
    cand_crossing_q <= product_crossing_q;
  end

  // Select rho and scale of the seed column
  for (genvar band = 0; band < JetBands; band++) begin : g_pick_band
    for (genvar bin = 0; bin < JetBins; bin++) begin : g_pick_bin
      localparam int unsigned Slot = band * JetBins + bin;
      localparam int unsigned FirstSite = BinFirstColumn[bin] - CoreColumnFirst;

      always_comb begin
        rho_pick[Slot]   = '0;
        scale_pick[Slot] = '0;
        for (int column = 0; column < BinWidth[bin]; column++) begin
          if (slot_column_q[Slot][column]) begin
            rho_pick[Slot] |= rho_sum_q[FirstSite+column];
            scale_pick[Slot] |= scale_q[done_bank_q][FirstSite+column];
          end
        end
      end
    end
  end

  // Subtract nine times the rho sum from four times T9
  always_comb begin
    for (int slot = 0; slot < JetSlots; slot++) begin
      difference[slot] = (DifferenceWidth'(slot_t9_q[slot]) << 2) -
          (DifferenceWidth'(rho_pick[slot]) << 3) - DifferenceWidth'(rho_pick[slot]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < JetSlots; slot++) begin
      subtracted_q[slot] <= difference[slot][DifferenceWidth-1] ? '0 :
          difference[slot][ScaledSumWidth-1:0];
      subtract_scale_q[slot] <= scale_pick[slot];
      subtract_seed_q[slot] <= slot_valid_q[slot];
      subtract_sat_q[slot] <= slot_sat_q[slot];
      subtract_phi_q[slot] <= slot_phi_q[slot];
      subtract_eta_q[slot] <= slot_eta_q[slot];
    end
  end

  // Scale by the column factor
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < JetSlots; slot++) begin
      product_q[slot] <= ProductWidth'(subtracted_q[slot]) * ProductWidth'(subtract_scale_q[slot]);
      product_seed_q[slot] <= subtract_seed_q[slot];
      product_sat_q[slot] <= subtract_sat_q[slot];
      product_phi_q[slot] <= subtract_phi_q[slot];
      product_eta_q[slot] <= subtract_eta_q[slot];
    end
  end

  // Round half up and saturate
  always_comb begin
    logic [RoundedWidth-1:0] rounded;
    for (int slot = 0; slot < JetSlots; slot++) begin
      rounded = RoundedWidth'(((ProductWidth + 1)'(product_q[slot]) + RoundHalf) >> RoundShift);
      if (product_sat_q[slot] || rounded > RoundedWidth'(EtMax)) begin
        calibrated_et[slot] = EtMax;
      end else begin
        calibrated_et[slot] = rounded[EtWidth-1:0];
      end
    end
  end

  // Drop empty slots and zero ET
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < JetSlots; slot++) begin
      cand_q[slot] <= '0;
      if (product_seed_q[slot] && calibrated_et[slot] != '0) begin
        cand_q[slot].valid <= 1'b1;
        cand_q[slot].et <= calibrated_et[slot];
        cand_q[slot].phi <= product_phi_q[slot];
        cand_q[slot].eta <= product_eta_q[slot];
        cand_q[slot].sat <= product_sat_q[slot];
      end
    end
  end

  assign cand.valid = cand_valid_q;
  assign cand.serial = cand_serial_q;
  assign cand.crossing = cand_crossing_q;
  assign cand.cand = cand_q;

endmodule
