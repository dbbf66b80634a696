// Window engine

module l1c_window
  import l1c_pkg::*;
  import l1c_window_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic               [1:0] quadrant_i,
    input logic                     eta_side_i,
          l1c_tower_if.window       tower,
          l1c_site_if.source        site
);

  localparam int unsigned TagStages = 3;

  // Tag and eta side, delayed with the data
  tag_t [TagStages-1:0] tag_q;
  tag_t site_tag_q;
  logic [1:0] eta_side_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_q <= '0;
      site_tag_q <= '0;
      eta_side_q <= '0;
    end else begin
      tag_q <= {tag_q[TagStages-2:0], tower.tag};
      site_tag_q <= tag_q[TagStages-1];
      eta_side_q <= {eta_side_q[0], eta_side_i};
    end
  end

  // Clear the arriving rows that lie outside the crossing
  cal_tower_t [RowsPerGroup-1:0][Columns-1:0] tower_kept;

  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      int chip_row;
      chip_row = RowsPerGroup * (int'(tower.tag.beat) - 1) + row;
      tower_kept[row] = (tower.tag.valid && chip_row >= 0 && chip_row < int'(Rows)) ?
          tower.tower[row] : '0;
    end
  end

  // Row stages of the arriving group
  row_site_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving;
  column_t [RowsPerGroup-1:0][Columns-1:0] arriving_column;

  for (genvar row = 0; row < RowsPerGroup; row++) begin : g_row
    l1c_window_row u_row (
        .clk_i   (clk_i),
        .tower_i (tower_kept[row]),
        .site_o  (arriving[row]),
        .column_o(arriving_column[row])
    );
  end

  // Split the arriving rows by field, for the line buffer and the column stages
  row_done_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving_wide;
  row5_sum_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving_sum5;
  column_t [RowsPerGroup-1:0][Columns-1:EdgeColumn] arriving_tower;
  half_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving_half;
  row3_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving_row3;

  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < CoreColumns; column++) begin
        arriving_wide[row][column].max9  = arriving[row][column].max9;
        arriving_wide[row][column].sum9  = arriving[row][column].sum9;
        arriving_wide[row][column].sat9  = arriving[row][column].sat9;
        arriving_sum5[row][column]       = arriving[row][column].sum5;
        arriving_half[row][column].low   = arriving[row][column].half_low;
        arriving_half[row][column].high  = arriving[row][column].half_high;
        arriving_row3[row][column].t_max = arriving[row][column].t3_max;
        arriving_row3[row][column].e_max = arriving[row][column].e3_max;
        arriving_row3[row][column].t_sum = arriving[row][column].sum3;
      end
      arriving_tower[row] = arriving_column[row][Columns-1:EdgeColumn];
    end
  end

  // Line buffer and row masks
  row_done_t [BufferRows-1:0][CoreColumns-1:0] held_wide;
  row5_sum_t [BufferRows-1:Row5First][CoreColumns-1:0] held_sum5;
  column_t [BufferRows-1:CentreLateFirst][Columns-1:EdgeColumn] held_tower;
  half_t [BufferRows-1:CentreRowFirst][CoreColumns-1:0] held_half;
  row3_t [BufferRows-1:Row3LateFirst][CoreColumns-1:0] held_row3;
  logic run_valid;
  logic [RowsPerGroup-1:0][WindowRows-1:0] row_upper;

  l1c_window_buffer u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .quadrant_i (quadrant_i),
      .beat_i     (tag_q[0].beat),
      .wide_i     (arriving_wide),
      .sum5_i     (arriving_sum5),
      .tower_i    (arriving_tower),
      .half_i     (arriving_half),
      .row3_i     (arriving_row3),
      .wide_o     (held_wide),
      .sum5_o     (held_sum5),
      .tower_o    (held_tower),
      .half_o     (held_half),
      .row3_o     (held_row3),
      .run_valid_o(run_valid),
      .row_upper_o(row_upper)
  );

  // Window rows, the held rows followed by the arriving group
  row_done_t [WindowRows-1:0][CoreColumns-1:0] wide_row;
  row5_sum_t [WindowRows-1:Row5First][CoreColumns-1:0] sum5_row;

  assign wide_row = {arriving_wide, held_wide};
  assign sum5_row = {arriving_sum5, held_sum5};

  // Partials that several centre rows read
  shared_site_t [CoreColumns-1:0] shared;
  run_max_t [CoreColumns-1:0] run_max;
  column_sum_t [RowsPerGroup-1:0][Columns-1:EdgeColumn] column_sum;

  l1c_window_shared u_shared (
      .clk_i       (clk_i),
      .wide_i      (wide_row),
      .sum5_i      (sum5_row[CentreRowFirst+RowsPerGroup-1:CentreRowFirst]),
      .tower_i     (held_tower[BufferRows-1:TowerRowFirst]),
      .run_valid_i (run_valid),
      .shared_o    (shared),
      .run_max_o   (run_max),
      .column_sum_o(column_sum)
  );

  // Column stages, one per centre row
  site_t [RowsPerGroup-1:0][CoreColumns-1:0] centre_site;

  for (genvar centre = 0; centre < RowsPerGroup; centre++) begin : g_centre
    l1c_window_centre #(
        .CentreIndex(centre)
    ) u_centre (
        .clk_i       (clk_i),
        .wide_i      (wide_row),
        .sum5_i      (sum5_row),
        .tower_i     (held_tower),
        .half_i      (held_half[CentreRowFirst+centre]),
        .shared_i    (shared),
        .run_max_i   (run_max),
        .row3_i      (held_row3),
        .column_sum_i(column_sum[centre]),
        .row_upper_i (row_upper[centre]),
        .eta_side_i  (eta_side_q[1]),
        .site_o      (centre_site[centre])
    );
  end

  // Site bus, site 28 i + column - 4
  assign site.tag = site_tag_q;

  always_comb begin
    for (int centre = 0; centre < RowsPerGroup; centre++) begin
      for (int column = 0; column < CoreColumns; column++) begin
        int index;
        index = CoreColumns * centre + column;
        site.t_centre[index] = centre_site[centre][column].t_centre;
        site.e_centre[index] = centre_site[centre][column].e_centre;
        site.t_3x3[index] = centre_site[centre][column].t_3x3;
        site.t_5x5[index] = centre_site[centre][column].t_5x5;
        site.t_9x9[index] = centre_site[centre][column].t_9x9;
        site.e_3x3[index] = centre_site[centre][column].e_3x3;
        site.h_3x3[index] = centre_site[centre][column].h_3x3;
        site.e_strip[index] = centre_site[centre][column].e_strip;
        site.t9_max_strict[index] = centre_site[centre][column].t9_max_strict;
        site.t9_max_loose[index] = centre_site[centre][column].t9_max_loose;
        site.e3_max_strict[index] = centre_site[centre][column].e3_max_strict;
        site.e3_max_loose[index] = centre_site[centre][column].e3_max_loose;
        site.t3_max_strict[index] = centre_site[centre][column].t3_max_strict;
        site.t3_max_loose[index] = centre_site[centre][column].t3_max_loose;
        site.t9_sat[index] = centre_site[centre][column].t9_sat;
        site.t3_sat[index] = centre_site[centre][column].t3_sat;
        site.e3_sat[index] = centre_site[centre][column].e3_sat;
      end
    end
  end

endmodule
