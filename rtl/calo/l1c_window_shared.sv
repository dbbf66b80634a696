// Window partials shared between centre rows

module l1c_window_shared
  import l1c_pkg::*;
  import l1c_window_pkg::*;
(
    input logic clk_i,
    input row_done_t [WindowRows-1:0][CoreColumns-1:0] wide_i,
    input row5_sum_t [CentreRowFirst+Centres-1:CentreRowFirst][CoreColumns-1:0] sum5_i,
    input column_t [BufferRows-1:TowerRowFirst][Columns-1:EdgeColumn] tower_i,
    input logic [Centres-1:0][WindowRows-1:0] row_upper_i,
    output shared_site_t [CoreColumns-1:0] shared_o,
    output class_flip_t [Centres-1:0] flip_o,
    output column_sum_t [Centres-1:0][Columns-1:EdgeColumn] column_sum_o
);

  localparam int unsigned ColumnSumWidth = TowerSumWidth + 2;
  localparam int unsigned CalColumnSumWidth = CalWidth + 2;

  // Reject a window shape the row sets below were not drawn for
  if (JetRadius != 4 || RowsPerGroup != 3 || BufferRows != 8) begin : g_shape
    $error("l1c_window_shared: row sets need a nine-row window and three centre rows");
  end

  // Stage 2: shared 9 x 9 and 5 x 5 partials
  // A shared maximum only takes rows outside the span of the centres that read it, because such a
  // row has the same class for all of them unless the quadrant seam lies between two of them, and
  // then every row of the set changes class together, so one swap bit per centre restores it.
  shared_site_t [CoreColumns-1:0] shared;

  always_comb begin
    for (int site = 0; site < CoreColumns; site++) begin
      shared[site].max_all = max_class(
        max_class(
          split(
            wide_i[2][site].max9, row_upper_i[0][2]
          ),
          split(
            wide_i[3][site].max9, row_upper_i[0][3])
        ),
        split(
          wide_i[8][site].max9, row_upper_i[0][8])
      );
      shared[site].max_low = max_class(
        max_class(
          split(
            wide_i[1][site].max9, row_upper_i[0][1]
          ),
          split(
            wide_i[6][site].max9, row_upper_i[0][6])
        ),
        split(
          wide_i[7][site].max9, row_upper_i[0][7])
      );
      shared[site].max_high = max_class(
        split(
          wide_i[4][site].max9, row_upper_i[1][4]
        ),
        split(
          wide_i[9][site].max9, row_upper_i[1][9])
      );

      shared[site].sum9_low = (sum9_t'(wide_i[2][site].sum9) + sum9_t'(wide_i[3][site].sum9)) +
          (sum9_t'(wide_i[4][site].sum9) + sum9_t'(wide_i[5][site].sum9));
      shared[site].sum9_high = (sum9_t'(wide_i[6][site].sum9) + sum9_t'(wide_i[7][site].sum9)) +
          sum9_t'(wide_i[8][site].sum9);
      shared[site].sum5_middle = (sum5_t'(sum5_i[4][site]) + sum5_t'(sum5_i[5][site])) +
          sum5_t'(sum5_i[6][site]);

      shared[site].sat9 = 1'b0;
      for (int row = 2; row <= 8; row++) begin
        shared[site].sat9 |= wide_i[row][site].sat9;
      end
    end
  end

  // Compare each centre's class of one row of a set with the reference centre's
  class_flip_t [Centres-1:0] flip;

  always_comb begin
    for (int centre = 0; centre < Centres; centre++) begin
      flip[centre].all  = row_upper_i[centre][2] ^ row_upper_i[0][2];
      flip[centre].low  = row_upper_i[centre][1] ^ row_upper_i[0][1];
      flip[centre].high = row_upper_i[centre][4] ^ row_upper_i[1][4];
    end
  end

  // Stage 2: column sums of the 3 x 3 windows
  // Centres 0 and 1 both read rows 4 and 5, and centres 1 and 2 both read rows 5 and 6.
  column_sum_t [Columns-1:EdgeColumn] pair_low;
  column_sum_t [Columns-1:EdgeColumn] pair_high;
  column_sum_t [Centres-1:0][Columns-1:EdgeColumn] column_sum;

  function automatic column_sum_t add_column(column_sum_t a, column_sum_t b);
    column_sum_t result;
    result.t_sum = a.t_sum + b.t_sum;
    result.e_sum = a.e_sum + b.e_sum;
    result.h_sum = a.h_sum + b.h_sum;
    result.sat = a.sat || b.sat;
    result.ecal_sat = a.ecal_sat || b.ecal_sat;
    return result;
  endfunction

  function automatic column_sum_t widen(column_t tower);
    column_sum_t result;
    result.t_sum = ColumnSumWidth'(tower.total);
    result.e_sum = CalColumnSumWidth'(tower.ecal);
    result.h_sum = CalColumnSumWidth'(tower.hcal);
    result.sat = tower.sat;
    result.ecal_sat = tower.ecal_sat;
    return result;
  endfunction

  always_comb begin
    for (int column = EdgeColumn; column < Columns; column++) begin
      pair_low[column] = add_column(widen(tower_i[4][column]), widen(tower_i[5][column]));
      pair_high[column] = add_column(widen(tower_i[5][column]), widen(tower_i[6][column]));
      column_sum[0][column] = add_column(widen(tower_i[3][column]), pair_low[column]);
      column_sum[1][column] = add_column(pair_low[column], widen(tower_i[6][column]));
      column_sum[2][column] = add_column(pair_high[column], widen(tower_i[7][column]));
    end
  end

  always_ff @(posedge clk_i) begin
    shared_o <= shared;
    flip_o <= flip;
    column_sum_o <= column_sum;
  end

endmodule
