// Window partials shared between centre rows

module l1c_window_shared
  import l1c_pkg::*;
  import l1c_window_pkg::*;
(
    input logic clk_i,
    input row_done_t [WindowRows-1:0][CoreColumns-1:0] wide_i,
    input row5_sum_t [CentreRowFirst+Centres-1:CentreRowFirst][CoreColumns-1:0] sum5_i,
    input column_t [BufferRows-1:TowerRowFirst][Columns-1:EdgeColumn] tower_i,
    input logic run_valid_i,
    output shared_site_t [CoreColumns-1:0] shared_o,
    output run_max_t [CoreColumns-1:0] run_max_o,
    output column_sum_t [Centres-1:0][Columns-1:EdgeColumn] column_sum_o
);

  localparam int unsigned CalColumnSumWidth = CalWidth + 2;

  // Reject a window shape the row sets below were not drawn for
  if (JetRadius != 4 || RowsPerGroup != 3 || BufferRows != 8) begin : g_shape
    $error("l1c_window_shared: row sets need a nine-row window and three centre rows");
  end

  // Stage 2: shared 9 x 9 and 5 x 5 sums
  always_comb begin
    for (int site = 0; site < CoreColumns; site++) begin
      shared_o[site].sum9 = sum9_t'(wide_i[2][site].sum9) + sum9_t'(wide_i[3][site].sum9) +
          sum9_t'(wide_i[4][site].sum9) + sum9_t'(wide_i[5][site].sum9) +
          sum9_t'(wide_i[6][site].sum9) + sum9_t'(wide_i[7][site].sum9) +
          sum9_t'(wide_i[8][site].sum9);
      shared_o[site].sum5 = sum5_t'(sum5_i[4][site]) + sum5_t'(sum5_i[5][site]) +
          sum5_t'(sum5_i[6][site]);

      shared_o[site].sat9 = 1'b0;
      for (int row = 2; row <= 8; row++) begin
        shared_o[site].sat9 |= wide_i[row][site].sat9;
      end
    end
  end

  // Stage 2: row maxima by runs of rows that share a class
  // A run over rows 0 to 5 is the run over rows 6 to 10 of one or two beats before, so only the
  // newest runs are compared and the rest are kept. The runs that end at row 2 are cleared while
  // row 2 lies before the crossing, because rows 0 and 1 can then hold rows from before it.
  total_t [CoreColumns-1:0] rows_6_8;
  total_t [CoreColumns-1:0] rows_7_8;
  total_t [CoreColumns-1:0] rows_9_10;
  total_t [1:0][CoreColumns-1:0] rows_6_8_q;
  total_t [1:0][CoreColumns-1:0] rows_7_8_q;
  total_t [1:0][CoreColumns-1:0] rows_9_10_q;

  always_comb begin
    for (int site = 0; site < CoreColumns; site++) begin
      rows_7_8[site]  = max_total(wide_i[7][site].max9, wide_i[8][site].max9);
      rows_6_8[site]  = max_total(wide_i[6][site].max9, rows_7_8[site]);
      rows_9_10[site] = max_total(wide_i[9][site].max9, wide_i[10][site].max9);
    end
  end

  always_ff @(posedge clk_i) begin
    rows_6_8_q  <= {rows_6_8_q[0], rows_6_8};
    rows_7_8_q  <= {rows_7_8_q[0], rows_7_8};
    rows_9_10_q <= {rows_9_10_q[0], rows_9_10};
  end

  always_comb begin
    for (int site = 0; site < CoreColumns; site++) begin
      run_max_o[site].rows_0_2  = run_valid_i ? rows_6_8_q[1][site] : '0;
      run_max_o[site].rows_1_2  = run_valid_i ? rows_7_8_q[1][site] : '0;
      run_max_o[site].rows_3_4  = rows_9_10_q[1][site];
      run_max_o[site].rows_3_5  = rows_6_8_q[0][site];
      run_max_o[site].rows_6_8  = rows_6_8[site];
      run_max_o[site].rows_7_8  = rows_7_8[site];
      run_max_o[site].rows_9_10 = rows_9_10[site];
    end
  end

  // Stage 2: ECAL column sums of the 3 x 3 windows
  // Centres 0 and 1 both read rows 4 and 5, and centres 1 and 2 both read rows 5 and 6.
  column_sum_t [Columns-1:EdgeColumn] pair_low;
  column_sum_t [Columns-1:EdgeColumn] pair_high;
  column_sum_t [Centres-1:0][Columns-1:EdgeColumn] column_sum;

  function automatic column_sum_t add_column(column_sum_t a, column_sum_t b);
    column_sum_t result;
    result.e_sum = a.e_sum + b.e_sum;
    result.sat = a.sat || b.sat;
    result.ecal_sat = a.ecal_sat || b.ecal_sat;
    return result;
  endfunction

  function automatic column_sum_t widen(cal_t ecal, logic sat, logic ecal_sat);
    column_sum_t result;
    result.e_sum = CalColumnSumWidth'(ecal);
    result.sat = sat;
    result.ecal_sat = ecal_sat;
    return result;
  endfunction

  // Widened towers of the 3 x 3 rows
  column_sum_t [BufferRows-1:TowerRowFirst][Columns-1:EdgeColumn] wide_tower;

  always_comb begin
    for (int row = TowerRowFirst; row < BufferRows; row++) begin
      for (int column = EdgeColumn; column < Columns; column++) begin
        wide_tower[row][column] = widen(tower_i[row][column].ecal, tower_i[row][column].sat,
                                        tower_i[row][column].ecal_sat);
      end
    end
  end

  always_comb begin
    for (int column = EdgeColumn; column < Columns; column++) begin
      pair_low[column] = add_column(wide_tower[4][column], wide_tower[5][column]);
      pair_high[column] = add_column(wide_tower[5][column], wide_tower[6][column]);
      column_sum[0][column] = add_column(wide_tower[3][column], pair_low[column]);
      column_sum[1][column] = add_column(pair_low[column], wide_tower[6][column]);
      column_sum[2][column] = add_column(pair_high[column], wide_tower[7][column]);
    end
  end

  always_ff @(posedge clk_i) begin
    column_sum_o <= column_sum;
  end

endmodule
