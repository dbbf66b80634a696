// Window column stages for one centre row

module l1c_window_centre
  import l1c_pkg::*;
  import l1c_window_pkg::*;
#(
    parameter int unsigned CentreIndex = 0
) (
    input logic clk_i,
    input row_done_t [WindowRows-1:0][CoreColumns-1:0] wide_i,
    input row5_sum_t [WindowRows-1:Row5First][CoreColumns-1:0] sum5_i,
    input column_t [BufferRows-1:TowerRowFirst][Columns-1:EdgeColumn] tower_i,
    input total_t [BufferRows-1:CentreRowFirst][EdgeColumn-1:0] outer_total_i,
    input shared_site_t [CoreColumns-1:0] shared_i,
    input class_flip_t flip_i,
    input column_sum_t [Columns-1:EdgeColumn] column_sum_i,
    input logic [WindowRows-1:0] row_valid_i,
    input logic [WindowRows-1:0] row_upper_i,
    input logic eta_side_i,
    output site_t [CoreColumns-1:0] site_o
);

  // Window rows of this centre: CentreIndex to CentreIndex + 8, centre in the middle
  localparam int unsigned Centre = CentreIndex + JetRadius;
  localparam int unsigned WindowFirst = CentreIndex;
  localparam int unsigned WindowLast = CentreIndex + 2 * JetRadius;
  localparam int unsigned HalfLeaves = JetRadius;

  // Rows of the 9 x 9 and 5 x 5 sums that no other centre reads
  localparam int unsigned OwnSumFirst = (CentreIndex < Centres - 1) ? WindowFirst : WindowLast - 1;
  localparam int unsigned OwnSumSecond = (CentreIndex == 0) ? WindowFirst + 1 : WindowLast;
  localparam int unsigned Own5First = (CentreIndex < Centres - 1) ? Centre - 2 : Centre + 1;
  localparam int unsigned Own5Second = (CentreIndex == 0) ? Centre - 1 : Centre + 2;

  // Column maxima of the 3 x 3 rows between the two column stages
  typedef struct packed {
    total_t t_upper;
    total_t t_lower;
    cal_t   e_upper;
    cal_t   e_lower;
    total_t t_centre;
    cal_t   e_centre;
  } column_max_t;

  // Own partials between the two column stages
  typedef struct packed {
    class_max_t max_own;
    class_max_t max_centre;
    sum9_t      sum9;
    sum5_t      sum5;
    logic       sat9;
  } partial_t;

  function automatic class_max_t swap(class_max_t value, logic flip);
    class_max_t result;
    result.strict = flip ? value.loose : value.strict;
    result.loose  = flip ? value.strict : value.loose;
    return result;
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

  // Stage 2: reduce the rows of the 9 x 9 and 5 x 5 windows that only this centre reads
  partial_t [CoreColumns-1:0] partial;

  always_comb begin
    for (int site = 0; site < CoreColumns; site++) begin
      class_max_t [HalfLeaves-1:0] half;
      total_t high;
      total_t low;
      int column;

      column = site + int'(CoreColumnFirst);

      // Rows left over from the shared maxima
      case (CentreIndex)
        0: begin
          partial[site].max_own = max_class(
            split(
              wide_i[0][site].max9, row_upper_i[0]
            ),
            split(
              wide_i[Centre+1][site].max9, row_upper_i[Centre+1])
          );
        end
        2: begin
          partial[site].max_own = max_class(
            max_class(
              split(
                wide_i[Centre-1][site].max9, row_upper_i[Centre-1]
              ),
              split(
                wide_i[Centre+1][site].max9, row_upper_i[Centre+1])
            ),
            split(
              wide_i[WindowLast][site].max9, row_upper_i[WindowLast])
          );
        end
        default: partial[site].max_own = '0;
      endcase

      // Centre row halves along eta
      for (int offset = 1; offset <= JetRadius; offset++) begin
        high = row_valid_i[Centre] ? centre_total[column+offset] : '0;
        low = row_valid_i[Centre] ? centre_total[column-offset] : '0;
        half[offset-1].strict = eta_side_i ? high : low;
        half[offset-1].loose = eta_side_i ? low : high;
      end
      partial[site].max_centre =
          max_class(max_class(half[0], half[1]), max_class(half[2], half[3]));

      partial[site].sum9 = sum9_t'(wide_i[OwnSumFirst][site].sum9) +
          sum9_t'(wide_i[OwnSumSecond][site].sum9);
      partial[site].sum5 = sum5_t'(sum5_i[Own5First][site]) + sum5_t'(sum5_i[Own5Second][site]);
      partial[site].sat9 = wide_i[OwnSumFirst][site].sat9 || wide_i[OwnSumSecond][site].sat9;
    end
  end

  // Stage 2: compare down each column of the 3 x 3 rows
  column_max_t [Columns-1:EdgeColumn] column_max;

  always_comb begin
    for (int column = EdgeColumn; column < Columns; column++) begin
      column_max[column] = '0;
      for (int row = Centre - 1; row <= Centre + 1; row += 2) begin
        if (row_valid_i[row]) begin
          if (row_upper_i[row]) begin
            column_max[column].t_upper =
                max_total(column_max[column].t_upper, tower_i[row][column].total);
            column_max[column].e_upper =
                max_cal(column_max[column].e_upper, tower_i[row][column].ecal);
          end else begin
            column_max[column].t_lower =
                max_total(column_max[column].t_lower, tower_i[row][column].total);
            column_max[column].e_lower =
                max_cal(column_max[column].e_lower, tower_i[row][column].ecal);
          end
        end
      end
      column_max[column].t_centre = tower_i[Centre][column].total;
      column_max[column].e_centre = tower_i[Centre][column].ecal;
    end
  end

  partial_t [CoreColumns-1:0] partial_q;
  column_max_t [Columns-1:EdgeColumn] column_max_q;
  logic centre_valid_q;
  logic eta_side_q;

  always_ff @(posedge clk_i) begin
    partial_q <= partial;
    column_max_q <= column_max;
    centre_valid_q <= row_valid_i[Centre];
    eta_side_q <= eta_side_i;
  end

  // Stage 3 reads one column past the chip edge, which holds zero
  column_max_t [Columns:EdgeColumn] held;
  column_sum_t [Columns:EdgeColumn] held_sum;

  assign held = {column_max_t'('0), column_max_q};
  assign held_sum = {column_sum_t'('0), column_sum_i};

  // Shared maxima as seen from this centre
  class_max_t [CoreColumns-1:0] max_all;
  class_max_t [CoreColumns-1:0] max_first;
  class_max_t [CoreColumns-1:0] max_second;

  always_comb begin
    for (int site = 0; site < CoreColumns; site++) begin
      max_all[site] = swap(shared_i[site].max_all, flip_i.all);
      case (CentreIndex)
        0: begin
          max_first[site]  = swap(shared_i[site].max_low, flip_i.low);
          max_second[site] = partial_q[site].max_own;
        end
        2: begin
          max_first[site]  = swap(shared_i[site].max_high, flip_i.high);
          max_second[site] = partial_q[site].max_own;
        end
        default: begin
          max_first[site]  = swap(shared_i[site].max_low, flip_i.low);
          max_second[site] = swap(shared_i[site].max_high, flip_i.high);
        end
      endcase
    end
  end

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
      site_o[site].t_3x3 <= Sum3Width'(held_sum[column-1].t_sum) +
          Sum3Width'(held_sum[column].t_sum) + Sum3Width'(held_sum[column+1].t_sum);
      site_o[site].t_5x5 <= shared_i[site].sum5_middle + partial_q[site].sum5;
      site_o[site].t_9x9 <= (shared_i[site].sum9_low + shared_i[site].sum9_high) +
          partial_q[site].sum9;
      site_o[site].e_3x3 <= Ecal3Width'(held_sum[column-1].e_sum) +
          Ecal3Width'(held_sum[column].e_sum) + Ecal3Width'(held_sum[column+1].e_sum);
      site_o[site].h_3x3 <= Hcal3Width'(held_sum[column-1].h_sum) +
          Hcal3Width'(held_sum[column].h_sum) + Hcal3Width'(held_sum[column+1].h_sum);
      site_o[site].e_strip <= StripWidth'(held_sum[column].e_sum);
      site_o[site].t9_max_strict <= max_total(
          max_total(
              max_all[site].strict, max_first[site].strict
          ),
          max_total(
              max_second[site].strict, partial_q[site].max_centre.strict)
      );
      site_o[site].t9_max_loose <= max_total(
          max_total(
              max_all[site].loose, max_first[site].loose
          ),
          max_total(
              max_second[site].loose, partial_q[site].max_centre.loose)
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
      site_o[site].t9_sat <= shared_i[site].sat9 || partial_q[site].sat9;
      site_o[site].t3_sat <= held_sum[column-1].sat || held_sum[column].sat ||
          held_sum[column+1].sat;
      site_o[site].e3_sat <= held_sum[column-1].ecal_sat || held_sum[column].ecal_sat ||
          held_sum[column+1].ecal_sat;
    end
  end

endmodule
