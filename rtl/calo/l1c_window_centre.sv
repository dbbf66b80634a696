// Window column stages for one centre row

module l1c_window_centre
  import l1c_pkg::*;
  import l1c_window_pkg::*;
#(
    parameter int unsigned CentreIndex = 0
) (
    input  logic                                                          clk_i,
    input  row_done_t [             BufferRows-1:0][     CoreColumns-1:0] wide_i,
    input  row5_sum_t [     BufferRows-1:Row5First][     CoreColumns-1:0] sum5_i,
    input  column_t   [ BufferRows-1:TowerRowFirst][Columns-1:EdgeColumn] tower_i,
    input  total_t    [BufferRows-1:CentreRowFirst][      EdgeColumn-1:0] outer_total_i,
    input  row_site_t [           RowsPerGroup-1:0][     CoreColumns-1:0] arriving_i,
    input  total_t    [           RowsPerGroup-1:0][     CoreColumns-1:0] arriving_far_i,
    input  logic      [             WindowRows-1:0]                       row_valid_i,
    input  logic      [             WindowRows-1:0]                       row_upper_i,
    input  logic                                                          eta_side_i,
    output site_t     [            CoreColumns-1:0]                       site_o
);

  // Window rows of this centre: CentreIndex to CentreIndex + 8, centre in the middle
  localparam int unsigned Centre = CentreIndex + JetRadius;
  localparam int unsigned WindowFirst = CentreIndex;
  localparam int unsigned WindowLast = CentreIndex + 2 * JetRadius;
  localparam int unsigned Leaves = 16;
  localparam int unsigned Partials = 4;
  localparam int unsigned Row5Partials = 2;
  localparam int unsigned ColumnSumWidth = TowerSumWidth + 2;
  localparam int unsigned CalColumnSumWidth = CalWidth + 2;

  typedef logic [Sum9Width-1:0] sum9_t;
  typedef logic [Sum5Width-1:0] sum5_t;

  // Site partials between the two column stages
  typedef struct packed {
    total_t [Partials-1:0]    t9_strict;
    total_t [Partials-1:0]    t9_loose;
    sum9_t [Partials-1:0]     t9_sum;
    sum5_t [Row5Partials-1:0] t5_sum;
    logic                     t9_sat;
  } partial_t;

  // Column partials of the 3 x 3 windows between the two column stages
  typedef struct packed {
    logic [ColumnSumWidth-1:0]    t_sum;
    logic [CalColumnSumWidth-1:0] e_sum;
    logic [CalColumnSumWidth-1:0] h_sum;
    total_t                       t_upper;
    total_t                       t_lower;
    cal_t                         e_upper;
    cal_t                         e_lower;
    total_t                       t_centre;
    cal_t                         e_centre;
    logic                         sat;
    logic                         ecal_sat;
  } column_partial_t;

  // Reduce sixteen leaves to four in two levels
  function automatic logic [Partials-1:0][TowerSumWidth-1:0] max_quarter(
      logic [Leaves-1:0][TowerSumWidth-1:0] leaf);
    logic [Leaves/2-1:0][TowerSumWidth-1:0] half;
    logic [Partials-1:0][TowerSumWidth-1:0] quarter;
    for (int index = 0; index < Leaves / 2; index++) begin
      half[index] = max_total(leaf[2*index], leaf[2*index+1]);
    end
    for (int index = 0; index < Partials; index++) begin
      quarter[index] = max_total(half[2*index], half[2*index+1]);
    end
    return quarter;
  endfunction

  function automatic logic [Partials-1:0][Sum9Width-1:0] sum_quarter(
      logic [Leaves-1:0][Sum9Width-1:0] leaf);
    logic [Partials-1:0][Sum9Width-1:0] quarter;
    for (int index = 0; index < Partials; index++) begin
      quarter[index] = (leaf[4*index] + leaf[4*index+1]) + (leaf[4*index+2] + leaf[4*index+3]);
    end
    return quarter;
  endfunction

  // Centre row totals, zero past column 31
  total_t [SpanColumns-1:0] centre_total;

  always_comb begin
    centre_total = '0;
    for (int column = 0; column < EdgeColumn; column++) begin
      centre_total[column] = outer_total_i[Centre][column];
    end
    for (int column = EdgeColumn; column < Columns; column++) begin
      centre_total[column] = tower_i[Centre][column].total;
    end
  end

  // Stage 2: mask the window rows and reduce the 9 x 9 and 5 x 5 windows
  partial_t [CoreColumns-1:0] partial;

  always_comb begin
    for (int site = 0; site < CoreColumns; site++) begin
      logic [Leaves-1:0][TowerSumWidth-1:0] strict_leaf;
      logic [Leaves-1:0][TowerSumWidth-1:0] loose_leaf;
      logic [Leaves-1:0][Sum9Width-1:0] sum_leaf;
      logic [4:0][Sum5Width-1:0] row5;
      total_t value;
      total_t high;
      total_t low;
      int column;
      int max_count;
      int sum_count;
      int row5_count;

      strict_leaf = '0;
      loose_leaf = '0;
      sum_leaf = '0;
      row5 = '0;
      max_count = 0;
      sum_count = 0;
      row5_count = 0;
      partial[site] = '0;
      column = site + int'(CoreColumnFirst);

      // Line buffer rows of the 9 x 9 window
      for (int row = WindowFirst; row <= WindowLast; row++) begin
        if (row < BufferRows) begin
          if (row_valid_i[row]) begin
            sum_leaf[sum_count] = Sum9Width'(wide_i[row][site].sum9);
            partial[site].t9_sat |= wide_i[row][site].sat9;
          end
          sum_count++;
          if (row != Centre) begin
            value = row_valid_i[row] ? wide_i[row][site].max9 : '0;
            strict_leaf[max_count] = row_upper_i[row] ? value : '0;
            loose_leaf[max_count] = row_upper_i[row] ? '0 : value;
            max_count++;
          end
        end
      end

      // Arriving rows of the 9 x 9 window
      // These rows left the row stages one level short, so their eight-wide part and the
      // tower at c + 4 enter the tree as two leaves to keep the column stages at four levels.
      for (int row = BufferRows; row <= WindowLast; row++) begin
        if (row_valid_i[row]) begin
          sum_leaf[sum_count]   = Sum9Width'(arriving_i[row-BufferRows][site].sum8);
          sum_leaf[sum_count+1] = Sum9Width'(arriving_far_i[row-BufferRows][site]);
          partial[site].t9_sat |= arriving_i[row-BufferRows][site].sat9;
        end
        sum_count += 2;
        for (int part = 0; part < 2; part++) begin
          if (part == 0) begin
            value = arriving_i[row-BufferRows][site].max8;
          end else begin
            value = arriving_far_i[row-BufferRows][site];
          end
          value = row_valid_i[row] ? value : '0;
          strict_leaf[max_count] = row_upper_i[row] ? value : '0;
          loose_leaf[max_count] = row_upper_i[row] ? '0 : value;
          max_count++;
        end
      end

      // Centre row halves along eta
      // Each half takes the last quarter of the tree, one tower per leaf, because the line
      // buffer holds the centre row as towers. The other rows never fill more than twelve leaves.
      for (int offset = 1; offset <= JetRadius; offset++) begin
        high = centre_total[column+offset];
        low  = centre_total[column-offset];
        if (row_valid_i[Centre]) begin
          strict_leaf[Leaves-offset] = eta_side_i ? high : low;
          loose_leaf[Leaves-offset]  = eta_side_i ? low : high;
        end
      end

      partial[site].t9_strict = max_quarter(strict_leaf);
      partial[site].t9_loose = max_quarter(loose_leaf);
      partial[site].t9_sum = sum_quarter(sum_leaf);

      // Rows of the 5 x 5 window
      for (int row = Centre - 2; row <= Centre + 2; row++) begin
        if (row < BufferRows) begin
          row5[row5_count] = row_valid_i[row] ? Sum5Width'(sum5_i[row][site]) : '0;
        end else begin
          row5[row5_count] = row_valid_i[row] ?
              Sum5Width'(arriving_i[row-BufferRows][site].sum5) : '0;
        end
        row5_count++;
      end
      partial[site].t5_sum[0] = (row5[0] + row5[1]) + (row5[2] + row5[3]);
      partial[site].t5_sum[1] = row5[4];
    end
  end

  // Stage 2: add and compare down each column of the 3 x 3 rows
  column_partial_t [Columns-1:EdgeColumn] column_partial;

  always_comb begin
    for (int column = EdgeColumn; column < Columns; column++) begin
      column_partial[column] = '0;
      for (int row = Centre - 1; row <= Centre + 1; row++) begin
        if (row_valid_i[row]) begin
          column_partial[column].t_sum += ColumnSumWidth'(tower_i[row][column].total);
          column_partial[column].e_sum += CalColumnSumWidth'(tower_i[row][column].ecal);
          column_partial[column].h_sum += CalColumnSumWidth'(tower_i[row][column].hcal);
          column_partial[column].sat |= tower_i[row][column].sat;
          column_partial[column].ecal_sat |= tower_i[row][column].ecal_sat;
          if (row != Centre) begin
            if (row_upper_i[row]) begin
              column_partial[column].t_upper =
                  max_total(column_partial[column].t_upper, tower_i[row][column].total);
              column_partial[column].e_upper =
                  max_cal(column_partial[column].e_upper, tower_i[row][column].ecal);
            end else begin
              column_partial[column].t_lower =
                  max_total(column_partial[column].t_lower, tower_i[row][column].total);
              column_partial[column].e_lower =
                  max_cal(column_partial[column].e_lower, tower_i[row][column].ecal);
            end
          end
        end
      end
      column_partial[column].t_centre = tower_i[Centre][column].total;
      column_partial[column].e_centre = tower_i[Centre][column].ecal;
    end
  end

  partial_t [CoreColumns-1:0] partial_q;
  column_partial_t [Columns-1:EdgeColumn] column_partial_q;
  logic centre_valid_q;
  logic eta_side_q;

  always_ff @(posedge clk_i) begin
    partial_q <= partial;
    column_partial_q <= column_partial;
    centre_valid_q <= row_valid_i[Centre];
    eta_side_q <= eta_side_i;
  end

  // Stage 3 reads one column past the chip edge, which holds zero
  column_partial_t [Columns:EdgeColumn] held;

  assign held = {column_partial_t'('0), column_partial_q};

  // Stage 3: finish the 9 x 9 and 5 x 5 windows, add and compare across the 3 x 3 columns
  always_ff @(posedge clk_i) begin
    for (int site = 0; site < CoreColumns; site++) begin
      int column;
      total_t t_high;
      total_t t_low;
      cal_t e_high;
      cal_t e_low;

      column = site + int'(CoreColumnFirst);
      t_high = centre_valid_q ? held[column+1].t_centre : '0;
      t_low  = centre_valid_q ? held[column-1].t_centre : '0;
      e_high = centre_valid_q ? held[column+1].e_centre : '0;
      e_low  = centre_valid_q ? held[column-1].e_centre : '0;

      site_o[site].t_centre <= held[column].t_centre;
      site_o[site].e_centre <= held[column].e_centre;
      site_o[site].t_3x3 <= Sum3Width'(held[column-1].t_sum) + Sum3Width'(held[column].t_sum) +
          Sum3Width'(held[column+1].t_sum);
      site_o[site].t_5x5 <= partial_q[site].t5_sum[0] + partial_q[site].t5_sum[1];
      site_o[site].t_9x9 <= (partial_q[site].t9_sum[0] + partial_q[site].t9_sum[1]) +
          (partial_q[site].t9_sum[2] + partial_q[site].t9_sum[3]);
      site_o[site].e_3x3 <= Ecal3Width'(held[column-1].e_sum) + Ecal3Width'(held[column].e_sum) +
          Ecal3Width'(held[column+1].e_sum);
      site_o[site].h_3x3 <= Hcal3Width'(held[column-1].h_sum) + Hcal3Width'(held[column].h_sum) +
          Hcal3Width'(held[column+1].h_sum);
      site_o[site].e_strip <= StripWidth'(held[column].e_sum);
      site_o[site].t9_max_strict <= max_total(
          max_total(
              partial_q[site].t9_strict[0], partial_q[site].t9_strict[1]
          ),
          max_total(
              partial_q[site].t9_strict[2], partial_q[site].t9_strict[3])
      );
      site_o[site].t9_max_loose <= max_total(
          max_total(
              partial_q[site].t9_loose[0], partial_q[site].t9_loose[1]
          ),
          max_total(
              partial_q[site].t9_loose[2], partial_q[site].t9_loose[3])
      );
      site_o[site].e3_max_strict <= max_cal(
          max_cal(
              held[column-1].e_upper, held[column].e_upper
          ),
          max_cal(
              held[column+1].e_upper, eta_side_q ? e_high : e_low)
      );
      site_o[site].e3_max_loose <= max_cal(
          max_cal(
              held[column-1].e_lower, held[column].e_lower
          ),
          max_cal(
              held[column+1].e_lower, eta_side_q ? e_low : e_high)
      );
      site_o[site].t3_max_strict <= max_total(
          max_total(
              held[column-1].t_upper, held[column].t_upper
          ),
          max_total(
              held[column+1].t_upper, eta_side_q ? t_high : t_low)
      );
      site_o[site].t3_max_loose <= max_total(
          max_total(
              held[column-1].t_lower, held[column].t_lower
          ),
          max_total(
              held[column+1].t_lower, eta_side_q ? t_low : t_high)
      );
      site_o[site].t9_sat <= partial_q[site].t9_sat;
      site_o[site].t3_sat <= held[column-1].sat || held[column].sat || held[column+1].sat;
      site_o[site].e3_sat <= held[column-1].ecal_sat || held[column].ecal_sat ||
          held[column+1].ecal_sat;
    end
  end

endmodule
