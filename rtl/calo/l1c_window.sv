// Window engine

module l1c_window
  import l1c_pkg::*;
  import l1c_window_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
          l1c_cfg_if.unit     cfg,
          l1c_tower_if.window tower,
          l1c_site_if.source  site
);

  localparam int unsigned TagStages = 3;
  localparam int unsigned EtaSideStages = 3;

  // Tag and eta side, delayed with the data
  tag_t [TagStages-1:0] tag_q;
  tag_t site_tag_q;
  logic [EtaSideStages-1:0] eta_side_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_q <= '0;
      site_tag_q <= '0;
      eta_side_q <= '0;
    end else begin
      tag_q <= {tag_q[TagStages-2:0], tower.tag};
      site_tag_q <= tag_q[TagStages-1];
      eta_side_q <= {eta_side_q[EtaSideStages-2:0], cfg.eta_side};
    end
  end

  // Row stages of the arriving group
  // Rows outside the crossing pass unchanged. They reach only the windows of halo sites, which
  // no consumer of the site bus reads.
  row_site_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving;
  column_t [RowsPerGroup-1:0][Columns-1:0] arriving_column;

  for (genvar row = 0; row < RowsPerGroup; row++) begin : g_row
    l1c_window_row u_row (
        .clk_i   (clk_i),
        .tower_i (tower.tower[row]),
        .site_o  (arriving[row]),
        .column_o(arriving_column[row])
    );
  end

  // Split the arriving rows by field, one set for each part
  row_sum9_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving_sum9;
  row5_sum_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving_sum5;
  total_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving_max9;
  half_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving_half;
  row3_sum_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving_sum3;
  row3_max_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving_max3;
  tower_ecal_t [RowsPerGroup-1:0][Columns-1:EdgeColumn] arriving_ecal;
  total_t [RowsPerGroup-1:0][Columns-1:EdgeColumn] arriving_total;

  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < CoreColumns; column++) begin
        arriving_sum9[row][column].sum9  = arriving[row][column].sum9;
        arriving_sum9[row][column].sat9  = arriving[row][column].sat9;
        arriving_sum5[row][column]       = arriving[row][column].sum5;
        arriving_max9[row][column]       = arriving[row][column].max9;
        arriving_half[row][column].low   = arriving[row][column].half_low;
        arriving_half[row][column].high  = arriving[row][column].half_high;
        arriving_sum3[row][column]       = arriving[row][column].sum3;
        arriving_max3[row][column].t_max = arriving[row][column].t3_max;
        arriving_max3[row][column].e_max = arriving[row][column].e3_max;
      end
      for (int column = EdgeColumn; column < Columns; column++) begin
        arriving_ecal[row][column].ecal = arriving_column[row][column].ecal;
        arriving_ecal[row][column].sat = arriving_column[row][column].sat;
        arriving_ecal[row][column].ecal_sat = arriving_column[row][column].ecal_sat;
        arriving_total[row][column] = arriving_column[row][column].total;
      end
    end
  end

  // 9 x 9 and 5 x 5 sums
  sum9_site_t [Centres-1:0][CoreColumns-1:0] sum9_site;

  l1c_window_sum9 u_sum9 (
      .clk_i (clk_i),
      .wide_i(arriving_sum9),
      .sum5_i(arriving_sum5),
      .site_o(sum9_site)
  );

  // 9 x 9 maxima and row classes
  logic [Centres-1:0] below_upper;
  logic [Centres-1:0] above_upper;
  class_max_t [Centres-1:0][CoreColumns-1:0] max9_site;

  l1c_window_max9 u_max9 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .quadrant_i   (cfg.quadrant),
      .beat_i       (tag_q[0].beat),
      .eta_side_i   (eta_side_q[1]),
      .max9_i       (arriving_max9),
      .half_i       (arriving_half),
      .below_upper_o(below_upper),
      .above_upper_o(above_upper),
      .site_o       (max9_site)
  );

  // 3 x 3 sums
  cal_t [Centres-1:0][Columns-1:EdgeColumn] centre_ecal;
  sum3_site_t [Centres-1:0][CoreColumns-1:0] sum3_site;

  l1c_window_sum3 u_sum3 (
      .clk_i        (clk_i),
      .sum3_i       (arriving_sum3),
      .tower_i      (arriving_ecal),
      .centre_ecal_o(centre_ecal),
      .site_o       (sum3_site)
  );

  // Centre towers and 3 x 3 maxima
  max3_site_t [Centres-1:0][CoreColumns-1:0] max3_site;

  l1c_window_max3 u_max3 (
      .clk_i        (clk_i),
      .row3_i       (arriving_max3),
      .total_i      (arriving_total),
      .centre_ecal_i(centre_ecal),
      .below_upper_i(below_upper),
      .above_upper_i(above_upper),
      .eta_side_i   (eta_side_q[2]),
      .site_o       (max3_site)
  );

  // Site bus, site 28 i + column - 4
  assign site.tag = site_tag_q;

  always_comb begin
    for (int centre = 0; centre < Centres; centre++) begin
      for (int column = 0; column < CoreColumns; column++) begin
        int index;
        index = CoreColumns * centre + column;
        site.t_centre[index] = max3_site[centre][column].t_centre;
        site.e_centre[index] = sum3_site[centre][column].e_centre;
        site.t_3x3[index] = sum3_site[centre][column].t_3x3;
        site.t_5x5[index] = sum9_site[centre][column].t_5x5;
        site.t_9x9[index] = sum9_site[centre][column].t_9x9;
        site.e_3x3[index] = sum3_site[centre][column].e_3x3;
        site.h_3x3[index] = sum3_site[centre][column].h_3x3;
        site.e_strip[index] = sum3_site[centre][column].e_strip;
        site.t9_max_strict[index] = max9_site[centre][column].strict;
        site.t9_max_loose[index] = max9_site[centre][column].loose;
        site.e3_max_strict[index] = max3_site[centre][column].e3_max_strict;
        site.e3_max_loose[index] = max3_site[centre][column].e3_max_loose;
        site.t3_max_strict[index] = max3_site[centre][column].t3_max_strict;
        site.t3_max_loose[index] = max3_site[centre][column].t3_max_loose;
        site.t9_sat[index] = sum9_site[centre][column].t9_sat;
        site.t3_sat[index] = sum3_site[centre][column].t3_sat;
        site.e3_sat[index] = sum3_site[centre][column].e3_sat;
      end
    end
  end

endmodule
