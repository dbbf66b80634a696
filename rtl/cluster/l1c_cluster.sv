// e/γ and τ clustering

module l1c_cluster
  import l1c_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
           l1c_cfg_if.unit                          cfg,
    output logic                 [CfgDataWidth-1:0] cfg_rdata_o,
           l1c_site_if.cluster                      site,
           l1c_cluster_if.source                    egamma,
           l1c_cluster_if.source                    tau
);

  localparam int unsigned Banks = 2;
  localparam int unsigned RegWidth = 8;
  localparam int unsigned ByteBits = 2;
  localparam logic [CfgAddrWidth-1:ByteBits] MirrorBit = RegMirrorOffset[CfgAddrWidth-1:ByteBits];

  // Banked registers in address order from EG_SEED_THR
  localparam int unsigned ClusterRegs = 6;
  localparam int unsigned RegIndexWidth = $clog2(ClusterRegs);
  localparam int unsigned EgSeedThr = 0;
  localparam int unsigned TauSeedThr = 1;
  localparam int unsigned EgHoe = 2;
  localparam int unsigned EgShape = 3;
  localparam int unsigned EgIsoThr = 4;
  localparam int unsigned TauIsoThr = 5;
  localparam logic [ClusterRegs-1:0][RegWidth-1:0] RegReset = {
    8'd10, 8'd8, 8'd204, 8'd32, 8'd6, 8'd4
  };
  localparam logic [CfgAddrWidth-1:ByteBits] FirstWord = RegEgSeedThr[CfgAddrWidth-1:ByteBits];

  // Slot geometry
  localparam int unsigned BinColumns = ClusterBinColumns;
  localparam int unsigned Bins = CoreColumns / BinColumns;
  localparam int unsigned BinSites = RowsPerGroup * BinColumns;
  localparam int unsigned SlotsPerBin = ClusterSlotsPerBin;
  localparam int unsigned SiteBeats = 1 << BeatWidth;
  localparam int unsigned PositionWidth = CorePositionWidth;

  // Arithmetic
  localparam int unsigned HoeFraction = 7;
  localparam int unsigned ShapeFraction = 8;
  localparam int unsigned MarginWidth = Ecal3Width + RegWidth + 1;
  localparam int unsigned RoundedWidth = Sum3Width + 1 - CalFraction;
  localparam logic [Sum3Width:0] RoundHalf = (Sum3Width + 1)'(1) << (CalFraction - 1);

  // Check that the bins tile the core columns, an even and an odd slot each
  if (SlotsPerBin != 2 || Bins * BinColumns != CoreColumns) begin : g_slot_check
    $error("l1c_cluster: the core columns must fill whole bins of two slots each");
  end

  typedef logic [BinSites-1:0] bin_mask_t;

  // Seed of one class after slot selection
  typedef struct packed {
    logic [Ecal3Width-1:0]    e3;
    logic [Hcal3Width-1:0]    h3;
    logic [StripWidth-1:0]    strip;
    logic [Sum5Width-1:0]     t5;
    logic [Sum3Width-1:0]     t3;
    logic                     esat3;
    logic [PositionWidth-1:0] phi;
    logic [PositionWidth-1:0] eta;
  } eg_seed_t;

  typedef struct packed {
    logic [Sum5Width-1:0]     t5;
    logic [Sum3Width-1:0]     t3;
    logic                     sat3;
    logic [PositionWidth-1:0] phi;
    logic [PositionWidth-1:0] eta;
  } tau_seed_t;

  // Candidate fields below the valid bit
  typedef struct packed {
    logic [EtWidth-1:0]       et;
    logic [PositionWidth-1:0] phi;
    logic [PositionWidth-1:0] eta;
    logic                     sat;
    logic                     shape;
    logic [IsoRawWidth-1:0]   iso_raw;
  } cand_body_t;

  // Rows of a beat on the site bus
  typedef struct packed {
    logic                     core;
    logic [PositionWidth-1:0] phi;
  } row_info_t;

  typedef row_info_t [SiteBeats-1:0][RowsPerGroup-1:0] row_table_t;

  // Beat b carries rows 3 (b - 1) - 4 onwards, because the window engine waits for the rows above
  function automatic row_table_t make_row_table();
    row_table_t table_out;
    int         row;
    table_out = '0;
    for (int beat = 0; beat < int'(BeatsPerCrossing); beat++) begin
      for (int offset = 0; offset < int'(RowsPerGroup); offset++) begin
        row = int'(RowsPerGroup) * (beat - 1) - int'(CoreRowFirst) + offset;
        if (row >= int'(CoreRowFirst) && row <= int'(CoreRowLast)) begin
          table_out[beat][offset].core = 1'b1;
          table_out[beat][offset].phi  = PositionWidth'(row - int'(CoreRowFirst));
        end
      end
    end
    return table_out;
  endfunction

  localparam row_table_t RowTable = make_row_table();

  // Keep the lowest or the highest hit of a bin
  function automatic bin_mask_t lowest_hit(bin_mask_t hit);
    bin_mask_t pick;
    logic      seen;
    pick = '0;
    seen = 1'b0;
    for (int index = 0; index < int'(BinSites); index++) begin
      pick[index] = hit[index] && !seen;
      seen = seen || hit[index];
    end
    return pick;
  endfunction

  function automatic bin_mask_t highest_hit(bin_mask_t hit);
    bin_mask_t pick;
    logic      seen;
    pick = '0;
    seen = 1'b0;
    for (int index = int'(BinSites) - 1; index >= 0; index--) begin
      pick[index] = hit[index] && !seen;
      seen = seen || hit[index];
    end
    return pick;
  endfunction

  // Round a 3 x 3 sum to the output ET
  function automatic logic [EtWidth-1:0] output_et(logic [Sum3Width-1:0] sum, logic sat);
    logic [RoundedWidth-1:0] rounded;
    rounded = RoundedWidth'(((Sum3Width + 1)'(sum) + RoundHalf) >> CalFraction);
    if (sat || rounded > RoundedWidth'(EtMax)) begin
      return EtMax;
    end
    return rounded[EtWidth-1:0];
  endfunction

  // Configuration registers
  logic [Banks-1:0][ClusterRegs-1:0][RegWidth-1:0] reg_q;
  logic [CfgAddrWidth-1:ByteBits] reg_word;
  logic [CfgAddrWidth-1:ByteBits] reg_offset;
  logic [RegIndexWidth-1:0] reg_index;
  logic reg_mirror;
  logic reg_hit;

  // Seed test
  row_info_t [RowsPerGroup-1:0] row_info;
  logic [ClusterRegs-1:0][RegWidth-1:0] crossing_reg;
  logic [RegWidth-1:0] eg_thr;
  logic [RegWidth-1:0] tau_thr;
  logic [CalWidth-1:0] eg_level;
  logic [TowerSumWidth-1:0] tau_level;
  logic [SitesPerBeat-1:0] eg_seed;
  logic [SitesPerBeat-1:0] tau_seed;
  eg_seed_t [SitesPerBeat-1:0] eg_site;
  tau_seed_t [SitesPerBeat-1:0] tau_site;

  // Slot selection
  logic [ClusterSlots-1:0] eg_found;
  logic [ClusterSlots-1:0] tau_found;
  eg_seed_t [ClusterSlots-1:0] eg_pick;
  tau_seed_t [ClusterSlots-1:0] tau_pick;

  // Stage 1
  tag_t select_tag_q;
  logic [ClusterSlots-1:0] eg_found_q;
  logic [ClusterSlots-1:0] tau_found_q;
  eg_seed_t [ClusterSlots-1:0] eg_seed_q;
  tau_seed_t [ClusterSlots-1:0] tau_seed_q;
  logic [RegWidth-1:0] hoe_q;
  logic [RegWidth-1:0] shape_q;
  logic [IsoThrWidth-1:0] select_eg_iso_q;
  logic [IsoThrWidth-1:0] select_tau_iso_q;

  // Stage 2
  logic [ClusterSlots-1:0] eg_valid;
  logic [ClusterSlots-1:0] tau_valid;
  cand_body_t [ClusterSlots-1:0] eg_body;
  cand_body_t [ClusterSlots-1:0] tau_body;
  tag_t cand_tag_q;
  logic [IsoThrWidth-1:0] eg_iso_q;
  logic [IsoThrWidth-1:0] tau_iso_q;
  logic [ClusterSlots-1:0] eg_valid_q;
  logic [ClusterSlots-1:0] tau_valid_q;
  cand_body_t [ClusterSlots-1:0] eg_body_q;
  cand_body_t [ClusterSlots-1:0] tau_body_q;

  // Decode register addresses, mirror reads included
  assign reg_mirror = (cfg.addr[CfgAddrWidth-1:ByteBits] & MirrorBit) != '0;
  assign reg_word = cfg.addr[CfgAddrWidth-1:ByteBits] & ~MirrorBit;
  assign reg_offset = reg_word - FirstWord;
  assign reg_index = reg_offset[ByteBits+RegIndexWidth-1:ByteBits];
  assign reg_hit = reg_offset < (CfgAddrWidth - ByteBits)'(ClusterRegs);

  // Write both banks
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reg_q <= {Banks{RegReset}};
    end else if (cfg.valid && cfg.write && !reg_mirror && reg_hit) begin
      reg_q[cfg.bank][reg_index] <= cfg.wdata[RegWidth-1:0];
    end
  end

  // Return read data one cycle after the request
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_rdata_o <= '0;
    end else if (cfg.valid && !cfg.write && reg_hit) begin
      cfg_rdata_o <= CfgDataWidth'(reg_q[cfg.bank][reg_index]);
    end else begin
      cfg_rdata_o <= '0;
    end
  end

  // Take the crossing's bank and rows
  assign row_info = RowTable[site.tag.beat];
  assign crossing_reg = reg_q[site.tag.bank];

  always_comb begin
    eg_thr  = crossing_reg[EgSeedThr];
    tau_thr = crossing_reg[TauSeedThr];
    if (eg_thr == '0) begin
      eg_thr = RegWidth'(1);
    end
    if (tau_thr == '0) begin
      tau_thr = RegWidth'(1);
    end
    eg_level  = CalWidth'(eg_thr) << CalFraction;
    tau_level = TowerSumWidth'(tau_thr) << CalFraction;
  end

  // Test every site for both classes
  for (genvar s = 0; s < SitesPerBeat; s++) begin : g_site
    localparam int unsigned Offset = s / CoreColumns;
    localparam int unsigned Column = s % CoreColumns;

    assign eg_seed[s] = site.tag.valid && row_info[Offset].core &&
        site.e_centre[s] > site.e3_max_strict[s] &&
        site.e_centre[s] >= site.e3_max_loose[s] &&
        site.e_centre[s] >= eg_level;
    assign tau_seed[s] = site.tag.valid && row_info[Offset].core &&
        site.t_centre[s] > site.t3_max_strict[s] &&
        site.t_centre[s] >= site.t3_max_loose[s] &&
        site.t_centre[s] >= tau_level;

    always_comb begin
      eg_site[s].e3 = site.e_3x3[s];
      eg_site[s].h3 = site.h_3x3[s];
      eg_site[s].strip = site.e_strip[s];
      eg_site[s].t5 = site.t_5x5[s];
      eg_site[s].t3 = site.t_3x3[s];
      eg_site[s].esat3 = site.e3_sat[s];
      eg_site[s].phi = row_info[Offset].phi;
      eg_site[s].eta = PositionWidth'(Column);
      tau_site[s].t5 = site.t_5x5[s];
      tau_site[s].t3 = site.t_3x3[s];
      tau_site[s].sat3 = site.t3_sat[s];
      tau_site[s].phi = row_info[Offset].phi;
      tau_site[s].eta = PositionWidth'(Column);
    end
  end

  // Put the first seed of a bin in row-major order in its even slot and a second in the odd slot
  for (genvar bin = 0; bin < Bins; bin++) begin : g_bin
    localparam int unsigned Slot = SlotsPerBin * bin;

    bin_mask_t eg_hit;
    bin_mask_t tau_hit;
    bin_mask_t eg_first;
    bin_mask_t eg_last;
    bin_mask_t tau_first;
    bin_mask_t tau_last;

    always_comb begin
      for (int index = 0; index < int'(BinSites); index++) begin
        eg_hit[index]  = eg_seed[(index/BinColumns)*CoreColumns+bin*BinColumns+index%BinColumns];
        tau_hit[index] = tau_seed[(index/BinColumns)*CoreColumns+bin*BinColumns+index%BinColumns];
      end
      eg_first  = lowest_hit(eg_hit);
      eg_last   = highest_hit(eg_hit);
      tau_first = lowest_hit(tau_hit);
      tau_last  = highest_hit(tau_hit);
    end

    assign eg_found[Slot] = eg_hit != '0;
    assign eg_found[Slot+1] = (eg_hit & ~eg_first) != '0;
    assign tau_found[Slot] = tau_hit != '0;
    assign tau_found[Slot+1] = (tau_hit & ~tau_first) != '0;

    always_comb begin
      eg_pick[Slot] = '0;
      eg_pick[Slot+1] = '0;
      tau_pick[Slot] = '0;
      tau_pick[Slot+1] = '0;
      for (int index = 0; index < int'(BinSites); index++) begin
        int s;
        s = (index / BinColumns) * CoreColumns + bin * BinColumns + index % BinColumns;
        eg_pick[Slot] |= eg_first[index] ? eg_site[s] : '0;
        eg_pick[Slot+1] |= eg_last[index] ? eg_site[s] : '0;
        tau_pick[Slot] |= tau_first[index] ? tau_site[s] : '0;
        tau_pick[Slot+1] |= tau_last[index] ? tau_site[s] : '0;
      end
    end
  end

  // Register the selected seeds with the crossing's settings
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      select_tag_q <= '0;
      eg_found_q   <= '0;
      tau_found_q  <= '0;
    end else begin
      select_tag_q <= site.tag;
      eg_found_q   <= eg_found;
      tau_found_q  <= tau_found;
    end
  end

  always_ff @(posedge clk_i) begin
    eg_seed_q <= eg_pick;
    tau_seed_q <= tau_pick;
    hoe_q <= crossing_reg[EgHoe];
    shape_q <= crossing_reg[EgShape];
    select_eg_iso_q <= crossing_reg[EgIsoThr];
    select_tau_iso_q <= crossing_reg[TauIsoThr];
  end

  // Build the candidates of every slot
  always_comb begin
    logic [MarginWidth-1:0] hoe_margin;
    logic [MarginWidth-1:0] shape_margin;
    for (int slot = 0; slot < int'(ClusterSlots); slot++) begin
      // Keep each test as one product minus a shifted sum, so the difference folds into the
      // multiplier's adder tree and only its sign is used.
      hoe_margin = MarginWidth'(hoe_q) * MarginWidth'(eg_seed_q[slot].e3) -
          (MarginWidth'(eg_seed_q[slot].h3) << HoeFraction);
      shape_margin = (MarginWidth'(eg_seed_q[slot].strip) << ShapeFraction) -
          MarginWidth'(shape_q) * MarginWidth'(eg_seed_q[slot].e3);

      eg_body[slot].et = output_et(Sum3Width'(eg_seed_q[slot].e3), eg_seed_q[slot].esat3);
      eg_body[slot].phi = eg_seed_q[slot].phi;
      eg_body[slot].eta = eg_seed_q[slot].eta;
      eg_body[slot].sat = eg_seed_q[slot].esat3;
      eg_body[slot].shape = !shape_margin[MarginWidth-1];
      eg_body[slot].iso_raw = IsoRawWidth'(eg_seed_q[slot].t5) - IsoRawWidth'(eg_seed_q[slot].t3);
      eg_valid[slot] = eg_found_q[slot] && !hoe_margin[MarginWidth-1] && eg_body[slot].et != '0;

      tau_body[slot].et = output_et(tau_seed_q[slot].t3, tau_seed_q[slot].sat3);
      tau_body[slot].phi = tau_seed_q[slot].phi;
      tau_body[slot].eta = tau_seed_q[slot].eta;
      tau_body[slot].sat = tau_seed_q[slot].sat3;
      tau_body[slot].shape = 1'b0;
      tau_body[slot].iso_raw =
          IsoRawWidth'(tau_seed_q[slot].t5) - IsoRawWidth'(tau_seed_q[slot].t3);
      tau_valid[slot] = tau_found_q[slot] && tau_body[slot].et != '0;
    end
  end

  // Register the candidates, empty slots as zero
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cand_tag_q  <= '0;
      eg_valid_q  <= '0;
      tau_valid_q <= '0;
    end else begin
      cand_tag_q  <= select_tag_q;
      eg_valid_q  <= eg_valid;
      tau_valid_q <= tau_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    eg_iso_q  <= select_eg_iso_q;
    tau_iso_q <= select_tau_iso_q;
    for (int slot = 0; slot < int'(ClusterSlots); slot++) begin
      eg_body_q[slot]  <= eg_valid[slot] ? eg_body[slot] : '0;
      tau_body_q[slot] <= tau_valid[slot] ? tau_body[slot] : '0;
    end
  end

  // Drive both cluster buses
  assign egamma.tag = cand_tag_q;
  assign egamma.iso_thr = eg_iso_q;
  assign tau.tag = cand_tag_q;
  assign tau.iso_thr = tau_iso_q;

  always_comb begin
    for (int slot = 0; slot < int'(ClusterSlots); slot++) begin
      egamma.cand[slot].valid = eg_valid_q[slot];
      egamma.cand[slot].et = eg_body_q[slot].et;
      egamma.cand[slot].phi = eg_body_q[slot].phi;
      egamma.cand[slot].eta = eg_body_q[slot].eta;
      egamma.cand[slot].sat = eg_body_q[slot].sat;
      egamma.cand[slot].shape = eg_body_q[slot].shape;
      egamma.cand[slot].iso_raw = eg_body_q[slot].iso_raw;
      tau.cand[slot].valid = tau_valid_q[slot];
      tau.cand[slot].et = tau_body_q[slot].et;
      tau.cand[slot].phi = tau_body_q[slot].phi;
      tau.cand[slot].eta = tau_body_q[slot].eta;
      tau.cand[slot].sat = tau_body_q[slot].sat;
      tau.cand[slot].shape = tau_body_q[slot].shape;
      tau.cand[slot].iso_raw = tau_body_q[slot].iso_raw;
    end
  end

endmodule
