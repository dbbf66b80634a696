// Tower calibration

module l1c_tower_cal
  import l1c_pkg::*;
  import l1c_tower_cal_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
           l1c_cfg_if.unit                        cfg,
    output logic               [CfgDataWidth-1:0] cfg_rdata_o,
           l1c_raw_if.sink                        raw,
           l1c_tower_if.source                    tower
);

  localparam int unsigned CalStages = 3;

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
  raw_tower_t [Parts-1:0][RowsPerGroup-1:0][PartColumns-1:0] part_raw;
  cal_tower_t [Parts-1:0][RowsPerGroup-1:0][PartColumns-1:0] part_tower;

  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        part_raw[column/PartColumns][row][column%PartColumns] = raw.tower[row][column];
        tower.tower[row][column] = part_tower[column/PartColumns][row][column%PartColumns];
      end
    end
  end

  // Calibrate each column group
  // Every part registers the access and keeps and reads the tables of its own columns.
  word_t [Parts-1:0] part_rdata;

  for (genvar part = 0; part < Parts; part++) begin : g_part
    l1c_tower_cal_columns #(
        .FirstColumn(part * PartColumns)
    ) u_columns (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .cfg_valid_i(cfg.valid),
        .cfg_write_i(cfg.write),
        .cfg_addr_i (cfg.addr[CfgAddrWidth-1:WordLsb]),
        .cfg_wdata_i(cfg.wdata),
        .cfg_bank_i (cfg.bank),
        .cfg_rdata_o(part_rdata[part]),
        .bank_i     (raw.tag.bank),
        .raw_tower_i(part_raw[part]),
        .tower_o    (part_tower[part])
    );
  end

  // Merge the groups' read words
  always_comb begin
    cfg_rdata_o = '0;
    for (int part = 0; part < Parts; part++) begin
      cfg_rdata_o |= part_rdata[part];
    end
  end

endmodule
