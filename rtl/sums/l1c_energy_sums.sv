// Energy sums

module l1c_energy_sums
  import l1c_pkg::*;
  import l1c_trig_table::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
           l1c_cfg_if.unit                         cfg,
    output logic                [CfgDataWidth-1:0] cfg_rdata_o,
           l1c_tower_if.sums                       tower,
           l1c_jet_cand_if.sums                    jet_cand,
           l1c_sums_if.source                      sums
);

  localparam int unsigned Banks = 2;
  localparam int unsigned ByteBits = 2;
  localparam logic [CfgAddrWidth-1:ByteBits] MirrorBit = RegMirrorOffset[CfgAddrWidth-1:ByteBits];
  localparam int unsigned SumThrWidth = 8;
  localparam int unsigned HtThrWidth = EtWidth;
  localparam logic [SumThrWidth-1:0] SumThrReset = 8'd1;
  localparam logic [HtThrWidth-1:0] HtThrReset = 12'd60;
  localparam logic [CoreColumns-1:0] MaskReset = '1;
  localparam int unsigned PositionWidth = CorePositionWidth;
  localparam int unsigned Trigs = 2;
  localparam int unsigned Cos = 0;
  localparam int unsigned Sin = 1;

  // Sum word
  localparam int unsigned SumValueWidth = 24;
  localparam int unsigned WordEt = 0;
  localparam int unsigned WordHt = 1;
  localparam int unsigned WordMex = 2;
  localparam int unsigned WordMey = 3;

  // Tower side widths
  localparam int unsigned QuarterWidth = TowerSumWidth + 2;
  localparam int unsigned HalfWidth = TowerSumWidth + 4;
  localparam int unsigned RowSumWidth = TowerSumWidth + $clog2(CoreColumns);
  localparam int unsigned LowBits = 15;
  localparam int unsigned HighBits = RowSumWidth - LowBits;
  localparam int unsigned LowProductWidth = TrigWidth + LowBits + 1;
  localparam int unsigned HighProductWidth = TrigWidth + HighBits + 1;
  localparam int unsigned LowBeatWidth = LowProductWidth + 2;
  localparam int unsigned HighBeatWidth = HighProductWidth + 2;
  localparam int unsigned LowTotalWidth = LowProductWidth + $clog2(CoreRows);
  localparam int unsigned HighTotalWidth = HighProductWidth + $clog2(CoreRows);
  localparam int unsigned EtBeatWidth = RowSumWidth + 2;
  localparam int unsigned EtTotalWidth = RowSumWidth + $clog2(CoreRows);
  localparam int unsigned EtRoundShift = CalFraction;
  localparam int unsigned MissingRoundShift = 17;
  localparam int unsigned MissingWidth = HighTotalWidth + 1 + LowBits - MissingRoundShift;

  // Jet side widths
  localparam int unsigned JetQuarterWidth = EtWidth + 2;
  localparam int unsigned JetHalfWidth = EtWidth + 4;
  localparam int unsigned HtWidth = EtWidth + $clog2(JetSlots);

  // Adder trees of groups of four, sized for the full grid. A reduced grid fills fewer groups
  // and the rest read as zero.
  localparam int unsigned Quarters = CoreColumns / 4;
  localparam int unsigned QuarterSlots = 7;
  localparam int unsigned JetQuarters = JetSlots / 4;
  localparam int unsigned JetQuarterSlots = 6;

  // Per-crossing tower results, kept until the jets of the crossing arrive
  localparam int unsigned StoreBits = 1;

  // Rows 4 and 21 arrive on beats 2 and 8
  localparam beat_t FirstCoreBeat = beat_t'(CoreRowFirst / RowsPerGroup + 1);
  localparam beat_t LastCoreBeat = beat_t'(CoreRowLast / RowsPerGroup + 1);
  localparam int unsigned BeatSlots = 1 << BeatWidth;

  // Edges after X_n, with tower beat b sampled at X_n - 2 + b
  localparam int unsigned TowerLead = 2;
  localparam int unsigned TowerStages = 8;
  localparam int unsigned JetStages = 4;
  localparam int unsigned CandidateEdge = 15;
  localparam int unsigned StoreEdge = int'(LastCoreBeat) - TowerLead + TowerStages;

  // Sums leave at X_n + 19, far ahead of the framer reading word 7 at X_n + 38
  localparam int unsigned SumsEdge = CandidateEdge + JetStages;
  localparam int unsigned SumsLatestEdge = FramerSlot + 1;

  // Largest values the grid allows
  localparam longint unsigned TowerLargest = 2 * ((longint'(1) << CalWidth) - 1);
  localparam longint unsigned RowLargest = CoreColumns * TowerLargest;
  localparam longint unsigned EtLargest = (CoreRows * RowLargest + 64) >> EtRoundShift;
  localparam longint unsigned HtLargest = JetSlots * longint'(EtMax);
  localparam longint unsigned MissingLargest = (CoreRows * RowLargest *
      (longint'(1) << (TrigWidth - 1)) + (longint'(1) << (MissingRoundShift - 1))) >>
      MissingRoundShift;

  // No sum can pass 24 bits on this grid. Only saturated inputs set a flag and no clamp is built.
  // Elaboration stops here if the grid or the formats ever grow.
  if (EtLargest >= (longint'(1) << SumValueWidth) ||
      HtLargest >= (longint'(1) << SumValueWidth) ||
      MissingLargest >= (longint'(1) << (SumValueWidth - 1))) begin : g_fit_check
    $error("l1c_energy_sums: a sum can exceed 24 bits, add the clamp");
  end

  if (CoreColumns % 4 != 0 || Quarters > QuarterSlots || JetSlots % 4 != 0 ||
      JetQuarters > JetQuarterSlots) begin : g_tree_check
    $error("l1c_energy_sums: the grid does not fit the adder trees");
  end

  if (StoreEdge >= CandidateEdge || SumsEdge > SumsLatestEdge) begin : g_edge_check
    $error("l1c_energy_sums: the tower results or the sums are late");
  end

  typedef logic [TowerSumWidth-1:0] tower_sum_t;
  typedef logic [RowSumWidth-1:0] row_sum_t;
  typedef logic signed [LowProductWidth-1:0] low_product_t;
  typedef logic signed [HighProductWidth-1:0] high_product_t;
  typedef logic signed [LowBeatWidth-1:0] low_beat_t;
  typedef logic signed [HighBeatWidth-1:0] high_beat_t;
  typedef logic signed [LowTotalWidth-1:0] low_total_t;
  typedef logic signed [HighTotalWidth-1:0] high_total_t;
  typedef logic signed [MissingWidth-1:0] missing_t;
  typedef logic [EtWidth-1:0] jet_et_t;

  typedef struct packed {
    logic    restart;
    logic    finish;
    logic    bank;
    serial_t serial;
  } control_t;

  typedef struct packed {
    logic [SumValueWidth-1:0] et;
    logic [SumValueWidth-1:0] mex;
    logic [SumValueWidth-1:0] mey;
    logic                     sat;
    logic                     bank;
  } tower_result_t;

  // Row of each beat offset
  typedef struct packed {
    logic                     core;
    logic [PositionWidth-1:0] phi;
  } row_info_t;

  typedef row_info_t [BeatSlots-1:0][RowsPerGroup-1:0] row_table_t;

  function automatic row_table_t make_row_table();
    row_table_t table_out;
    int         row;
    table_out = '0;
    for (int beat = 1; beat <= int'(RowGroups); beat++) begin
      for (int offset = 0; offset < int'(RowsPerGroup); offset++) begin
        row = int'(RowsPerGroup) * (beat - 1) + offset;
        if (row >= int'(CoreRowFirst) && row <= int'(CoreRowLast)) begin
          table_out[beat][offset].core = 1'b1;
          table_out[beat][offset].phi  = PositionWidth'(row - int'(CoreRowFirst));
        end
      end
    end
    return table_out;
  endfunction

  localparam row_table_t RowTable = make_row_table();

  function automatic logic [SumWidth-1:0] sum_word(logic [SumValueWidth-1:0] value, logic sat);
    logic [SumWidth-1:0] word;
    word = '0;
    word[SumValueWidth-1:0] = value;
    word[SumWidth-1] = sat;
    return word;
  endfunction

  // Configuration registers
  logic [Banks-1:0][SumThrWidth-1:0] sum_thr_q;
  logic [Banks-1:0][HtThrWidth-1:0] ht_thr_q;
  logic [Banks-1:0][CoreColumns-1:0] et_mask_q;
  logic [Banks-1:0][CoreColumns-1:0] ht_mask_q;
  logic [CfgAddrWidth-1:ByteBits] reg_word;
  logic reg_mirror;
  logic sum_thr_hit;
  logic ht_thr_hit;
  logic et_mask_hit;
  logic ht_mask_hit;

  // Tower selection
  row_info_t [RowsPerGroup-1:0] row_info;
  logic [SumThrWidth-1:0] sum_thr;
  logic [CoreColumns-1:0] et_mask;
  tower_sum_t [RowsPerGroup-1:0][CoreColumns-1:0] tower_total;
  logic [RowsPerGroup-1:0][CoreColumns-1:0] tower_keep;
  logic [RowsPerGroup-1:0][CoreColumns-1:0] tower_sat;
  tower_sum_t [RowsPerGroup-1:0][CoreColumns-1:0] select_value_q;
  logic [RowsPerGroup-1:0][CoreColumns-1:0] select_sat_q;
  logic [RowsPerGroup-1:0][TrigPhiWidth-1:0] select_phi_q;

  // Row sums
  logic [RowsPerGroup-1:0][CoreColumns/4-1:0][QuarterWidth-1:0] quarter_q;
  logic [RowsPerGroup-1:0][QuarterSlots-1:0][QuarterWidth-1:0] quarter_padded;
  logic [RowsPerGroup-1:0][1:0][HalfWidth-1:0] half_q;
  row_sum_t [RowsPerGroup-1:0] row_q;
  logic [RowsPerGroup-1:0][TrigPhiWidth-1:0] quarter_phi_q;
  logic [RowsPerGroup-1:0][TrigPhiWidth-1:0] half_phi_q;
  trig_t coef_q[Trigs][RowsPerGroup];
  logic quarter_sat_q;
  logic half_sat_q;
  logic row_sat_q;

  // Products and beat sums
  low_product_t low_product_q[Trigs][RowsPerGroup];
  high_product_t high_product_q[Trigs][RowsPerGroup];
  row_sum_t [RowsPerGroup-1:0] product_row_q;
  logic product_sat_q;
  low_beat_t low_pair_q[Trigs];
  low_beat_t low_single_q[Trigs];
  high_beat_t high_pair_q[Trigs];
  high_beat_t high_single_q[Trigs];
  logic [EtBeatWidth-1:0] et_pair_q;
  logic [EtBeatWidth-1:0] et_single_q;
  logic pair_sat_q;
  low_beat_t low_beat_q[Trigs];
  high_beat_t high_beat_q[Trigs];
  logic [EtBeatWidth-1:0] et_beat_q;
  logic beat_sat_q;

  // Crossing totals
  low_total_t low_total_q[Trigs];
  high_total_t high_total_q[Trigs];
  logic [EtTotalWidth-1:0] et_total_q;
  logic sat_total_q;
  logic whole_q;
  logic finish_q;
  logic finish_bank_q;
  serial_t finish_serial_q;
  missing_t missing[Trigs];
  logic [EtTotalWidth-EtRoundShift-1:0] et_rounded;
  tower_result_t finish_result;

  // Control along the tower pipeline, index 0 is the selection stage
  logic beat_valid;
  control_t beat_control;
  logic [TowerStages-2:0] stage_valid_q;
  control_t [TowerStages-2:0] control_q;

  // Result store
  logic store_read;
  logic store_read_hit;
  tower_result_t read_entry;

  // Jet selection and HT
  logic [HtThrWidth-1:0] ht_thr;
  logic [(1<<PositionWidth)-1:0] ht_mask;
  logic [JetSlots-1:0] jet_keep;
  jet_et_t [JetSlots-1:0] jet_value_q;
  logic [JetSlots-1:0] jet_sat_q;
  logic [JetSlots/4-1:0][JetQuarterWidth-1:0] jet_quarter_q;
  logic [JetQuarterSlots-1:0][JetQuarterWidth-1:0] jet_quarter_padded;
  logic [1:0][JetHalfWidth-1:0] jet_half_q;
  logic jet_quarter_sat_q;
  logic jet_half_sat_q;
  logic [JetStages-2:0] jet_valid_q;
  serial_t [JetStages-2:0] jet_serial_q;
  tower_result_t [JetStages-2:0] jet_tower_q;
  logic [HtWidth-1:0] ht;

  // Output
  logic sums_valid_q;
  serial_t sums_serial_q;
  logic [SumWords-1:0][SumWidth-1:0] sums_word_q;

  // Decode register addresses, mirror reads included
  assign reg_mirror = (cfg.addr[CfgAddrWidth-1:ByteBits] & MirrorBit) != '0;
  assign reg_word = cfg.addr[CfgAddrWidth-1:ByteBits] & ~MirrorBit;
  assign sum_thr_hit = reg_word == RegSumThr[CfgAddrWidth-1:ByteBits];
  assign ht_thr_hit = reg_word == RegHtThr[CfgAddrWidth-1:ByteBits];
  assign et_mask_hit = reg_word == RegEtMask[CfgAddrWidth-1:ByteBits];
  assign ht_mask_hit = reg_word == RegHtMask[CfgAddrWidth-1:ByteBits];

  // Write the addressed bank
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sum_thr_q <= {Banks{SumThrReset}};
      ht_thr_q  <= {Banks{HtThrReset}};
      et_mask_q <= {Banks{MaskReset}};
      ht_mask_q <= {Banks{MaskReset}};
    end else if (cfg.valid && cfg.write && !reg_mirror) begin
      if (sum_thr_hit) begin
        sum_thr_q[cfg.bank] <= cfg.wdata[SumThrWidth-1:0];
      end
      if (ht_thr_hit) begin
        ht_thr_q[cfg.bank] <= cfg.wdata[HtThrWidth-1:0];
      end
      if (et_mask_hit) begin
        et_mask_q[cfg.bank] <= cfg.wdata[CoreColumns-1:0];
      end
      if (ht_mask_hit) begin
        ht_mask_q[cfg.bank] <= cfg.wdata[CoreColumns-1:0];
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
        if (sum_thr_hit) begin
          cfg_rdata_o <= CfgDataWidth'(sum_thr_q[cfg.bank]);
        end else if (ht_thr_hit) begin
          cfg_rdata_o <= CfgDataWidth'(ht_thr_q[cfg.bank]);
        end else if (et_mask_hit) begin
          cfg_rdata_o <= CfgDataWidth'(et_mask_q[cfg.bank]);
        end else if (ht_mask_hit) begin
          cfg_rdata_o <= CfgDataWidth'(ht_mask_q[cfg.bank]);
        end
      end
    end
  end

  // Look up the rows and the bank of the beat
  assign row_info = RowTable[tower.tag.beat];
  assign sum_thr = sum_thr_q[tower.tag.bank];
  assign et_mask = et_mask_q[tower.tag.bank];

  assign beat_valid = tower.tag.valid && tower.tag.beat >= FirstCoreBeat &&
      tower.tag.beat <= LastCoreBeat;

  always_comb begin
    beat_control.restart = tower.tag.beat == FirstCoreBeat;
    beat_control.finish = tower.tag.beat == LastCoreBeat;
    beat_control.bank = tower.tag.bank;
    beat_control.serial = tower.tag.serial;
  end

  // Keep core towers at or above threshold in unmasked columns
  always_comb begin
    for (int offset = 0; offset < RowsPerGroup; offset++) begin
      for (int column = 0; column < CoreColumns; column++) begin
        tower_total[offset][column] =
            tower_sum_t'(tower.tower[offset][CoreColumnFirst+column].ecal) +
            tower_sum_t'(tower.tower[offset][CoreColumnFirst+column].hcal);
        tower_keep[offset][column] = tower.tag.valid && row_info[offset].core &&
            et_mask[column] && tower_total[offset][column][TowerSumWidth-1:CalFraction] >=
            (TowerSumWidth - CalFraction)'(sum_thr);
        tower_sat[offset][column] = tower.tower[offset][CoreColumnFirst+column].ecal_sat ||
            tower.tower[offset][CoreColumnFirst+column].hcal_sat;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int offset = 0; offset < RowsPerGroup; offset++) begin
      for (int column = 0; column < CoreColumns; column++) begin
        select_value_q[offset][column] <= tower_keep[offset][column] ?
            tower_total[offset][column] : '0;
      end
      select_phi_q[offset] <= TrigPhiWidth'(cfg.quadrant) * TrigPhiWidth'(CoreRows) +
          TrigPhiWidth'(row_info[offset].phi);
    end
    select_sat_q <= tower_keep & tower_sat;
  end

  // Step the beat control through the pipeline
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[TowerStages-3:0], beat_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    control_q <= {control_q[TowerStages-3:0], beat_control};
  end

  // Sum groups of four columns
  always_ff @(posedge clk_i) begin
    for (int offset = 0; offset < RowsPerGroup; offset++) begin
      for (int group = 0; group < CoreColumns / 4; group++) begin
        quarter_q[offset][group] <=
            (QuarterWidth'(select_value_q[offset][4*group]) +
             QuarterWidth'(select_value_q[offset][4*group+1])) +
            (QuarterWidth'(select_value_q[offset][4*group+2]) +
             QuarterWidth'(select_value_q[offset][4*group+3]));
      end
    end
    quarter_phi_q <= select_phi_q;
    quarter_sat_q <= |select_sat_q;
  end

  // Pad the groups
  always_comb begin
    quarter_padded = '0;
    for (int offset = 0; offset < RowsPerGroup; offset++) begin
      for (int group = 0; group < Quarters; group++) begin
        quarter_padded[offset][group] = quarter_q[offset][group];
      end
    end
  end

  // Sum the seven groups into two
  always_ff @(posedge clk_i) begin
    for (int offset = 0; offset < RowsPerGroup; offset++) begin
      half_q[offset][0] <= (HalfWidth'(quarter_padded[offset][0]) +
                            HalfWidth'(quarter_padded[offset][1])) +
          (HalfWidth'(quarter_padded[offset][2]) + HalfWidth'(quarter_padded[offset][3]));
      half_q[offset][1] <= (HalfWidth'(quarter_padded[offset][4]) +
                            HalfWidth'(quarter_padded[offset][5])) +
          HalfWidth'(quarter_padded[offset][6]);
    end
    half_phi_q <= quarter_phi_q;
    half_sat_q <= quarter_sat_q;
  end

  // Finish the row sums and fetch -C and -S, which lets the products add straight into MEx
  always_ff @(posedge clk_i) begin
    for (int offset = 0; offset < RowsPerGroup; offset++) begin
      row_q[offset] <= row_sum_t'(half_q[offset][0]) + row_sum_t'(half_q[offset][1]);
      coef_q[Cos][offset] <= -trig_cos(half_phi_q[offset]);
      coef_q[Sin][offset] <= -trig_sin(half_phi_q[offset]);
    end
    row_sat_q <= half_sat_q;
  end

  // Multiply the low 15 bits and the high bits of each row apart to stay within 16 by 16
  always_ff @(posedge clk_i) begin
    for (int trig = 0; trig < Trigs; trig++) begin
      for (int offset = 0; offset < RowsPerGroup; offset++) begin
        low_product_q[trig][offset] <= LowProductWidth'(coef_q[trig][offset]) *
            LowProductWidth'(signed'({1'b0, row_q[offset][LowBits-1:0]}));
        high_product_q[trig][offset] <= HighProductWidth'(coef_q[trig][offset]) *
            HighProductWidth'(signed'({1'b0, row_q[offset][RowSumWidth-1:LowBits]}));
      end
    end
    product_row_q <= row_q;
    product_sat_q <= row_sat_q;
  end

  // Add two rows, carry the third
  always_ff @(posedge clk_i) begin
    for (int trig = 0; trig < Trigs; trig++) begin
      low_pair_q[trig] <= LowBeatWidth'(low_product_q[trig][0]) +
          LowBeatWidth'(low_product_q[trig][1]);
      low_single_q[trig] <= LowBeatWidth'(low_product_q[trig][2]);
      high_pair_q[trig] <= HighBeatWidth'(high_product_q[trig][0]) +
          HighBeatWidth'(high_product_q[trig][1]);
      high_single_q[trig] <= HighBeatWidth'(high_product_q[trig][2]);
    end
    et_pair_q   <= EtBeatWidth'(product_row_q[0]) + EtBeatWidth'(product_row_q[1]);
    et_single_q <= EtBeatWidth'(product_row_q[2]);
    pair_sat_q  <= product_sat_q;
  end

  // Add the third row
  always_ff @(posedge clk_i) begin
    for (int trig = 0; trig < Trigs; trig++) begin
      low_beat_q[trig]  <= low_pair_q[trig] + low_single_q[trig];
      high_beat_q[trig] <= high_pair_q[trig] + high_single_q[trig];
    end
    et_beat_q  <= et_pair_q + et_single_q;
    beat_sat_q <= pair_sat_q;
  end

  // Accumulate the core beats of the crossing
  always_ff @(posedge clk_i) begin
    if (stage_valid_q[TowerStages-2]) begin
      for (int trig = 0; trig < Trigs; trig++) begin
        low_total_q[trig] <= (control_q[TowerStages-2].restart ? '0 : low_total_q[trig]) +
            LowTotalWidth'(low_beat_q[trig]);
        high_total_q[trig] <= (control_q[TowerStages-2].restart ? '0 : high_total_q[trig]) +
            HighTotalWidth'(high_beat_q[trig]);
      end
      et_total_q <= (control_q[TowerStages-2].restart ? '0 : et_total_q) + EtTotalWidth'(et_beat_q);
      sat_total_q <= (!control_q[TowerStages-2].restart && sat_total_q) || beat_sat_q;
    end
    finish_bank_q   <= control_q[TowerStages-2].bank;
    finish_serial_q <= control_q[TowerStages-2].serial;
  end

  // A crossing cut by reset has lost its first beats and is not stored
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      whole_q  <= 1'b0;
      finish_q <= 1'b0;
    end else begin
      if (stage_valid_q[TowerStages-2] && control_q[TowerStages-2].restart) begin
        whole_q <= 1'b1;
      end
      finish_q <= stage_valid_q[TowerStages-2] && control_q[TowerStages-2].finish && whole_q;
    end
  end

  // Round ET and the missing components
  // The low total is split at bit 15. Adding 2^16 and dropping 17 bits is the same as adding 2
  // above the split and dropping 2 more bits.
  always_comb begin
    logic [EtTotalWidth-1:0] et_half_up;
    et_half_up = et_total_q + EtTotalWidth'(1 << (EtRoundShift - 1));
    et_rounded = (EtTotalWidth - EtRoundShift)'(et_half_up >> EtRoundShift);
  end

  always_comb begin
    for (int trig = 0; trig < Trigs; trig++) begin
      logic signed [MissingWidth+1:0] upper;
      upper = (MissingWidth + 2)'(low_total_q[trig] >>> LowBits) +
          (MissingWidth + 2)'(high_total_q[trig]) + (MissingWidth + 2)'(2);
      missing[trig] = MissingWidth'(upper >>> 2);
    end
    finish_result.et   = SumValueWidth'(et_rounded);
    finish_result.mex  = SumValueWidth'(missing[Cos]);
    finish_result.mey  = SumValueWidth'(missing[Sin]);
    finish_result.sat  = sat_total_q;
    finish_result.bank = finish_bank_q;
  end

  // Store the crossing by serial, read it with the arriving jets
  assign store_read = jet_cand.valid;

  l1c_serial_store #(
      .IndexBits       (StoreBits),
      .Width           ($bits(tower_result_t)),
      .MissUntilWritten(1'b1)
  ) u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (finish_q),
      .write_serial_i(finish_serial_q),
      .write_data_i  (finish_result),
      .read_i        (store_read),
      .read_serial_i (jet_cand.serial),
      .read_data_o   (read_entry),
      .read_hit_o    (store_read_hit)
  );

  // Jets use the bank of their crossing
  assign ht_thr = ht_thr_q[read_entry.bank];

  always_comb begin
    ht_mask = '0;
    ht_mask[CoreColumns-1:0] = ht_mask_q[read_entry.bank];
  end

  // Keep jets at or above threshold in unmasked columns
  always_comb begin
    for (int slot = 0; slot < JetSlots; slot++) begin
      jet_keep[slot] = jet_cand.cand[slot].valid && jet_cand.cand[slot].et >= ht_thr &&
          ht_mask[jet_cand.cand[slot].eta];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < JetSlots; slot++) begin
      jet_value_q[slot] <= jet_keep[slot] ? jet_cand.cand[slot].et : '0;
      jet_sat_q[slot]   <= jet_keep[slot] && jet_cand.cand[slot].sat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      jet_valid_q <= '0;
    end else begin
      jet_valid_q <= {jet_valid_q[JetStages-3:0], store_read && store_read_hit};
    end
  end

  always_ff @(posedge clk_i) begin
    jet_serial_q <= {jet_serial_q[JetStages-3:0], jet_cand.serial};
    jet_tower_q  <= {jet_tower_q[JetStages-3:0], read_entry};
  end

  // Sum groups of four slots
  always_ff @(posedge clk_i) begin
    for (int group = 0; group < JetSlots / 4; group++) begin
      jet_quarter_q[group] <=
          (JetQuarterWidth'(jet_value_q[4*group]) + JetQuarterWidth'(jet_value_q[4*group+1])) +
          (JetQuarterWidth'(jet_value_q[4*group+2]) + JetQuarterWidth'(jet_value_q[4*group+3]));
    end
    jet_quarter_sat_q <= |jet_sat_q;
  end

  // Pad the groups
  always_comb begin
    jet_quarter_padded = '0;
    for (int group = 0; group < JetQuarters; group++) begin
      jet_quarter_padded[group] = jet_quarter_q[group];
    end
  end

  // Sum the six groups into two
  always_ff @(posedge clk_i) begin
    for (int half = 0; half < 2; half++) begin
      jet_half_q[half] <= (JetHalfWidth'(jet_quarter_padded[3*half]) +
                           JetHalfWidth'(jet_quarter_padded[3*half+1])) +
          JetHalfWidth'(jet_quarter_padded[3*half+2]);
    end
    jet_half_sat_q <= jet_quarter_sat_q;
  end

  assign ht = HtWidth'(jet_half_q[0]) + HtWidth'(jet_half_q[1]);

  // Form the sum words
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sums_valid_q <= 1'b0;
    end else begin
      sums_valid_q <= jet_valid_q[JetStages-2];
    end
  end

  always_ff @(posedge clk_i) begin
    sums_serial_q <= jet_serial_q[JetStages-2];
    sums_word_q[WordEt] <= sum_word(jet_tower_q[JetStages-2].et, jet_tower_q[JetStages-2].sat);
    sums_word_q[WordHt] <= sum_word(SumValueWidth'(ht), jet_half_sat_q);
    sums_word_q[WordMex] <= sum_word(jet_tower_q[JetStages-2].mex, jet_tower_q[JetStages-2].sat);
    sums_word_q[WordMey] <= sum_word(jet_tower_q[JetStages-2].mey, jet_tower_q[JetStages-2].sat);
  end

  assign sums.valid  = sums_valid_q;
  assign sums.serial = sums_serial_q;
  assign sums.word   = sums_word_q;

endmodule
