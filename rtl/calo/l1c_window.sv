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
  localparam int unsigned NewestRow = BufferRows - RowsPerGroup;

  // Region and tag, delayed with the data
  tag_t [TagStages-1:0] tag_q;
  tag_t site_tag_q;
  logic [1:0] quadrant_q;
  logic [1:0] eta_side_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_q <= '0;
      site_tag_q <= '0;
      quadrant_q <= '0;
      eta_side_q <= '0;
    end else begin
      tag_q <= {tag_q[TagStages-2:0], tower.tag};
      site_tag_q <= tag_q[TagStages-1];
      quadrant_q <= quadrant_i;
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

  // Window row masks for the group leaving the row stages
  logic [Row5First-1:0] row_valid;
  logic [RowsPerGroup-1:0][WindowRows-1:0] row_upper;
  logic [Row5First-1:0] row_valid_q;
  logic run_valid;
  logic run_valid_q;
  logic [RowsPerGroup-1:0][WindowRows-1:0] row_upper_q;

  always_comb begin
    int first_row;
    first_row = RowsPerGroup * int'(tag_q[0].beat) - int'(RowsPerGroup) - int'(BufferRows);
    for (int row = 0; row < Row5First; row++) begin
      row_valid[row] = first_row + row >= 0 && first_row + row < int'(Rows);
    end
    run_valid = first_row + 2 >= 0;
    for (int centre = 0; centre < RowsPerGroup; centre++) begin
      for (int row = 0; row < WindowRows; row++) begin
        row_upper[centre][row] = phi_key(first_row + row, quadrant_q) >
            phi_key(first_row + centre + int'(JetRadius), quadrant_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row_valid_q <= row_valid;
    run_valid_q <= run_valid;
    row_upper_q <= row_upper;
  end

  // Nine-wide partials of the arriving rows, for the line buffer and the column stages
  row_done_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving_wide;
  half_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving_half;
  row3_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving_row3;

  always_comb begin
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < CoreColumns; column++) begin
        arriving_wide[row][column].max9  = arriving[row][column].max9;
        arriving_wide[row][column].sum9  = arriving[row][column].sum9;
        arriving_wide[row][column].sat9  = arriving[row][column].sat9;
        arriving_half[row][column].low   = arriving[row][column].half_low;
        arriving_half[row][column].high  = arriving[row][column].half_high;
        arriving_row3[row][column].t_max = arriving[row][column].t3_max;
        arriving_row3[row][column].e_max = arriving[row][column].e3_max;
        arriving_row3[row][column].t_sum = arriving[row][column].sum3;
      end
    end
  end

  // Line buffer by window row
  // A field is held only from the first row that a window reads it. The 3 x 3 rows are held one
  // group longer, because stage 3 reads their maxima and the centre towers one cycle later.
  row_done_t [BufferRows-1:0][CoreColumns-1:0] wide_q;
  row5_sum_t [BufferRows-1:Row5First][CoreColumns-1:0] sum5_q;
  column_t [BufferRows-1:CentreLateFirst][Columns-1:EdgeColumn] tower_q;
  half_t [BufferRows-1:CentreRowFirst][CoreColumns-1:0] half_q;
  row3_t [BufferRows-1:Row3LateFirst][CoreColumns-1:0] row3_q;

  always_ff @(posedge clk_i) begin
    // Move the held rows up by one group
    for (int row = 0; row + RowsPerGroup < BufferRows; row++) begin
      wide_q[row] <= wide_q[row+RowsPerGroup];
    end
    for (int row = Row5First; row + RowsPerGroup < BufferRows; row++) begin
      sum5_q[row] <= sum5_q[row+RowsPerGroup];
    end
    for (int row = CentreLateFirst; row + RowsPerGroup < BufferRows; row++) begin
      tower_q[row] <= tower_q[row+RowsPerGroup];
    end
    for (int row = Row3LateFirst; row + RowsPerGroup < BufferRows; row++) begin
      row3_q[row] <= row3_q[row+RowsPerGroup];
    end
    for (int row = CentreRowFirst; row + RowsPerGroup < BufferRows; row++) begin
      half_q[row] <= half_q[row+RowsPerGroup];
    end

    // Load the arriving group as the newest rows
    for (int row = 0; row < RowsPerGroup; row++) begin
      wide_q[NewestRow+row] <= arriving_wide[row];
      for (int column = 0; column < CoreColumns; column++) begin
        sum5_q[NewestRow+row][column] <= arriving[row][column].sum5;
      end
      for (int column = EdgeColumn; column < Columns; column++) begin
        tower_q[NewestRow+row][column] <= arriving_column[row][column];
      end
      half_q[NewestRow+row] <= arriving_half[row];
      row3_q[NewestRow+row] <= arriving_row3[row];
    end
  end

  // Window rows
  // Rows outside the crossing arrive cleared. Only window rows 0 and 1 can still hold a row from
  // before the crossing's first beat when a site of the crossing reads them, so they alone keep
  // the row mask.
  row_done_t [WindowRows-1:0][CoreColumns-1:0] wide_row;
  row5_sum_t [WindowRows-1:Row5First][CoreColumns-1:0] sum5_row;

  always_comb begin
    for (int row = 0; row < WindowRows; row++) begin
      if (row < Row5First) begin
        wide_row[row] = row_valid_q[row] ? wide_q[row] : '0;
      end else if (row < BufferRows) begin
        wide_row[row] = wide_q[row];
      end else begin
        wide_row[row] = arriving_wide[row-BufferRows];
      end
    end
    for (int row = Row5First; row < WindowRows; row++) begin
      for (int column = 0; column < CoreColumns; column++) begin
        if (row < BufferRows) begin
          sum5_row[row][column] = sum5_q[row][column];
        end else begin
          sum5_row[row][column] = arriving[row-BufferRows][column].sum5;
        end
      end
    end
  end

  // Partials that several centre rows read
  shared_site_t [CoreColumns-1:0] shared;
  run_max_t [CoreColumns-1:0] run_max;
  column_sum_t [RowsPerGroup-1:0][Columns-1:EdgeColumn] column_sum;

  l1c_window_shared u_shared (
      .clk_i       (clk_i),
      .wide_i      (wide_row),
      .sum5_i      (sum5_row[CentreRowFirst+RowsPerGroup-1:CentreRowFirst]),
      .tower_i     (tower_q[BufferRows-1:TowerRowFirst]),
      .run_valid_i (run_valid_q),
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
        .tower_i     (tower_q),
        .half_i      (half_q[CentreRowFirst+centre]),
        .shared_i    (shared),
        .run_max_i   (run_max),
        .row3_i      (row3_q),
        .column_sum_i(column_sum[centre]),
        .row_upper_i (row_upper_q[centre]),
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
