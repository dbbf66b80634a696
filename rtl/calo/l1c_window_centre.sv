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
    input half_t [CoreColumns-1:0] half_i,
    input shared_site_t [CoreColumns-1:0] shared_i,
    input run_max_t [CoreColumns-1:0] run_max_i,
    input row3_t [BufferRows-1:TowerRowFirst][CoreColumns-1:0] row3_i,
    input column_sum_t [Columns-1:EdgeColumn] column_sum_i,
    input logic [WindowRows-1:0] row_upper_i,
    input logic eta_side_i,
    output site_t [CoreColumns-1:0] site_o
);

  // Window rows of this centre: CentreIndex to CentreIndex + 8, centre in the middle
  localparam int unsigned Centre = CentreIndex + JetRadius;
  localparam int unsigned WindowFirst = CentreIndex;
  localparam int unsigned WindowLast = CentreIndex + 2 * JetRadius;

  // Rows of the 9 x 9 and 5 x 5 sums that no other centre reads
  localparam int unsigned OwnSumFirst = (CentreIndex < Centres - 1) ? WindowFirst : WindowLast - 1;
  localparam int unsigned OwnSumSecond = (CentreIndex == 0) ? WindowFirst + 1 : WindowLast;
  localparam int unsigned Own5First = (CentreIndex < Centres - 1) ? Centre - 2 : Centre + 1;
  localparam int unsigned Own5Second = (CentreIndex == 0) ? Centre - 1 : Centre + 2;

  // Partials between the two column stages
  typedef struct packed {
    class_max_t           max9_fixed;
    class_max_t           max9_moving;
    total_t               t3_strict;
    total_t               t3_loose;
    cal_t                 e3_strict;
    cal_t                 e3_loose;
    total_t               t_centre;
    cal_t                 e_centre;
    logic [Sum3Width-1:0] t_3x3;
    sum9_t                t_9x9;
    sum5_t                t_5x5;
    logic                 t9_sat;
  } partial_t;

  function automatic cal_t keep_cal(cal_t value, logic keep);
    return keep ? value : '0;
  endfunction

  // Centre row towers, zero past column 31
  column_t [Columns:EdgeColumn] centre_tower;

  always_comb begin
    centre_tower = '0;
    for (int column = EdgeColumn; column < Columns; column++) begin
      centre_tower[column] = tower_i[Centre][column];
    end
  end

  // Stage 2: class the row maxima of the 9 x 9 and 3 x 3 windows, finish the T sums
  // Only the row runs that the quadrant seam can reach take their class from the row masks. The
  // other rows keep their class on every beat. A window holds one seam at most, so the classes of
  // the moving runs come in a few patterns only, and each pattern takes one shared maximum.
  partial_t [CoreColumns-1:0] partial;

  always_comb begin
    for (int site = 0; site < CoreColumns; site++) begin
      int column;
      total_t half_strict;
      total_t half_loose;
      total_t t_high;
      total_t t_low;
      cal_t e_high;
      cal_t e_low;
      total_t t_strict;
      total_t t_loose;
      cal_t e_strict;
      cal_t e_loose;
      row3_t below;
      row3_t above;
      total_t pair_max;
      total_t other_max;
      total_t all_max;

      column = site + int'(CoreColumnFirst);

      // Centre row neighbours along eta
      half_strict = eta_side_i ? half_i[site].high : half_i[site].low;
      half_loose = eta_side_i ? half_i[site].low : half_i[site].high;
      t_high = centre_tower[column+1].total;
      t_low = centre_tower[column-1].total;
      e_high = centre_tower[column+1].ecal;
      e_low = centre_tower[column-1].ecal;
      t_strict = eta_side_i ? t_high : t_low;
      t_loose = eta_side_i ? t_low : t_high;
      e_strict = eta_side_i ? e_high : e_low;
      e_loose = eta_side_i ? e_low : e_high;

      below = row3_i[Centre-1][site];
      above = row3_i[Centre+1][site];
      pair_max = '0;
      other_max = '0;
      all_max = '0;

      case (CentreIndex)
        0: begin
          partial[site].max9_fixed.strict = max_total(wide_i[5][site].max9, half_strict);
          partial[site].max9_fixed.loose = max_total(wide_i[3][site].max9, half_loose);
          pair_max = max_total(run_max_i[site].rows_0_2, run_max_i[site].rows_6_8);
          partial[site].max9_moving.strict = row_upper_i[0] ? pair_max :
              row_upper_i[6] ? run_max_i[site].rows_6_8 : '0;
          partial[site].max9_moving.loose = !row_upper_i[6] ? pair_max :
              !row_upper_i[0] ? run_max_i[site].rows_0_2 : '0;
          partial[site].t3_strict = max_total(above.t_max, t_strict);
          partial[site].t3_loose = max_total(below.t_max, t_loose);
          partial[site].e3_strict = max_cal(above.e_max, e_strict);
          partial[site].e3_loose = max_cal(below.e_max, e_loose);
        end
        1: begin
          partial[site].max9_fixed.strict = half_strict;
          partial[site].max9_fixed.loose = max_total(run_max_i[site].rows_3_4, half_loose);
          pair_max = max_total(run_max_i[site].rows_6_8, wide_i[9][site].max9);
          other_max = max_total(run_max_i[site].rows_1_2, wide_i[9][site].max9);
          all_max = max_total(run_max_i[site].rows_1_2, pair_max);
          partial[site].max9_moving.strict = row_upper_i[1] ? all_max : row_upper_i[9] ? pair_max :
              row_upper_i[6] ? run_max_i[site].rows_6_8 : '0;
          partial[site].max9_moving.loose = !row_upper_i[6] ? all_max : !row_upper_i[9] ? other_max :
              !row_upper_i[1] ? run_max_i[site].rows_1_2 : '0;
          partial[site].t3_strict = max_total(t_strict, row_upper_i[Centre+1] ? above.t_max : '0);
          partial[site].t3_loose =
              max_total(max_total(below.t_max, t_loose), row_upper_i[Centre+1] ? '0 : above.t_max);
          partial[site].e3_strict = max_cal(e_strict, keep_cal(above.e_max, row_upper_i[Centre+1]));
          partial[site].e3_loose =
              max_cal(max_cal(below.e_max, e_loose), keep_cal(above.e_max, !row_upper_i[Centre+1]));
        end
        default: begin
          partial[site].max9_fixed.strict = max_total(run_max_i[site].rows_7_8, half_strict);
          partial[site].max9_fixed.loose = half_loose;
          pair_max = max_total(wide_i[2][site].max9, run_max_i[site].rows_3_5);
          other_max = max_total(wide_i[2][site].max9, run_max_i[site].rows_9_10);
          all_max = max_total(pair_max, run_max_i[site].rows_9_10);
          partial[site].max9_moving.strict = row_upper_i[3] ? all_max : row_upper_i[2] ? other_max :
              row_upper_i[9] ? run_max_i[site].rows_9_10 : '0;
          partial[site].max9_moving.loose = !row_upper_i[9] ? all_max : !row_upper_i[2] ? pair_max :
              !row_upper_i[3] ? run_max_i[site].rows_3_5 : '0;
          partial[site].t3_strict =
              max_total(max_total(above.t_max, t_strict), row_upper_i[Centre-1] ? below.t_max : '0);
          partial[site].t3_loose = max_total(t_loose, row_upper_i[Centre-1] ? '0 : below.t_max);
          partial[site].e3_strict =
              max_cal(max_cal(above.e_max, e_strict), keep_cal(below.e_max, row_upper_i[Centre-1]));
          partial[site].e3_loose = max_cal(e_loose, keep_cal(below.e_max, !row_upper_i[Centre-1]));
        end
      endcase

      partial[site].t_3x3 = Sum3Width'(below.t_sum) + Sum3Width'(row3_i[Centre][site].t_sum) +
          Sum3Width'(above.t_sum);
      partial[site].t_centre = centre_tower[column].total;
      partial[site].e_centre = centre_tower[column].ecal;

      partial[site].t_9x9 = shared_i[site].sum9 + sum9_t'(wide_i[OwnSumFirst][site].sum9) +
          sum9_t'(wide_i[OwnSumSecond][site].sum9);
      partial[site].t_5x5 = shared_i[site].sum5 + sum5_t'(sum5_i[Own5First][site]) +
          sum5_t'(sum5_i[Own5Second][site]);
      partial[site].t9_sat = shared_i[site].sat9 || wide_i[OwnSumFirst][site].sat9 ||
          wide_i[OwnSumSecond][site].sat9;
    end
  end

  partial_t [CoreColumns-1:0] partial_q;

  always_ff @(posedge clk_i) begin
    partial_q <= partial;
  end

  // Stage 3 reads one column past the chip edge, which holds zero
  column_sum_t [Columns:EdgeColumn] held_sum;

  assign held_sum = {column_sum_t'('0), column_sum_i};

  // Stage 3: add across the 3 x 3 ECAL columns
  // The HCAL sum is taken as the T sum less the ECAL sum, because every tower total is exactly
  // its ECAL plus its HCAL value.
  always_ff @(posedge clk_i) begin
    for (int site = 0; site < CoreColumns; site++) begin
      int column;
      logic [Ecal3Width-1:0] e_sum;

      column = site + int'(CoreColumnFirst);
      e_sum = Ecal3Width'(held_sum[column-1].e_sum) + Ecal3Width'(held_sum[column].e_sum) +
          Ecal3Width'(held_sum[column+1].e_sum);

      site_o[site].t_centre <= partial_q[site].t_centre;
      site_o[site].e_centre <= partial_q[site].e_centre;
      site_o[site].t_3x3 <= partial_q[site].t_3x3;
      site_o[site].t_5x5 <= partial_q[site].t_5x5;
      site_o[site].t_9x9 <= partial_q[site].t_9x9;
      site_o[site].e_3x3 <= e_sum;
      site_o[site].h_3x3 <= Hcal3Width'(partial_q[site].t_3x3 - Sum3Width'(e_sum));
      site_o[site].e_strip <= StripWidth'(held_sum[column].e_sum);
      site_o[site].t9_max_strict <= max_total(
          partial_q[site].max9_fixed.strict, partial_q[site].max9_moving.strict
      );
      site_o[site].t9_max_loose <= max_total(
          partial_q[site].max9_fixed.loose, partial_q[site].max9_moving.loose
      );
      site_o[site].e3_max_strict <= partial_q[site].e3_strict;
      site_o[site].e3_max_loose <= partial_q[site].e3_loose;
      site_o[site].t3_max_strict <= partial_q[site].t3_strict;
      site_o[site].t3_max_loose <= partial_q[site].t3_loose;
      site_o[site].t9_sat <= partial_q[site].t9_sat;
      site_o[site].t3_sat <= held_sum[column-1].sat || held_sum[column].sat ||
          held_sum[column+1].sat;
      site_o[site].e3_sat <= held_sum[column-1].ecal_sat || held_sum[column].ecal_sat ||
          held_sum[column+1].ecal_sat;
    end
  end

endmodule
