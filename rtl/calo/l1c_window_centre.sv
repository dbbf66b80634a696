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
    input column_t [BufferRows-1:CentreLateFirst][Columns-1:EdgeColumn] tower_i,
    input half_t [CoreColumns-1:0] half_i,
    input shared_site_t [CoreColumns-1:0] shared_i,
    input run_max_t [CoreColumns-1:0] run_max_i,
    input row3_t [BufferRows-1:Row3LateFirst][CoreColumns-1:0] row3_i,
    input column_sum_t [Columns-1:EdgeColumn] column_sum_i,
    input logic [WindowRows-1:0] row_upper_i,
    input logic eta_side_i,
    output site_t [CoreColumns-1:0] site_o
);

  // Window rows of this centre: CentreIndex to CentreIndex + 8, centre in the middle
  localparam int unsigned Centre = CentreIndex + JetRadius;
  localparam int unsigned WindowFirst = CentreIndex;
  localparam int unsigned WindowLast = CentreIndex + 2 * JetRadius;

  // Buffer row of the centre in stage 3, one group after stage 2
  localparam int unsigned CentreLate = Centre - RowsPerGroup;

  // Rows of the 9 x 9 and 5 x 5 sums that no other centre reads
  localparam int unsigned OwnSumFirst = (CentreIndex < Centres - 1) ? WindowFirst : WindowLast - 1;
  localparam int unsigned OwnSumSecond = (CentreIndex == 0) ? WindowFirst + 1 : WindowLast;
  localparam int unsigned Own5First = (CentreIndex < Centres - 1) ? Centre - 2 : Centre + 1;
  localparam int unsigned Own5Second = (CentreIndex == 0) ? Centre - 1 : Centre + 2;

  // Partials between the two column stages
  typedef struct packed {
    total_t               t9_strict;
    total_t               t9_loose;
    logic [Sum3Width-1:0] t_3x3;
    sum9_t                t_9x9;
    sum5_t                t_5x5;
    logic                 t9_sat;
  } partial_t;

  function automatic cal_t keep_cal(cal_t value, logic keep);
    return keep ? value : '0;
  endfunction

  // Centre row towers in stage 3, zero past column 31
  column_t [Columns:EdgeColumn] centre_tower;

  always_comb begin
    centre_tower = '0;
    for (int column = EdgeColumn; column < Columns; column++) begin
      centre_tower[column] = tower_i[CentreLate][column];
    end
  end

  // Stage 2: class the row maxima of the 9 x 9 windows, finish the T sums
  // Only the row runs that the quadrant seam can reach take their class from the row masks. The
  // other rows keep their class on every beat. A window holds one seam at most, so the classes of
  // the moving runs come in a few patterns only, and each pattern takes one shared maximum.
  partial_t [CoreColumns-1:0] partial;

  always_comb begin
    for (int site = 0; site < CoreColumns; site++) begin
      total_t half_strict;
      total_t half_loose;
      total_t pair_max;
      total_t other_max;
      total_t all_max;
      class_max_t fixed;
      class_max_t moving;

      // Centre row halves along eta
      half_strict = eta_side_i ? half_i[site].high : half_i[site].low;
      half_loose = eta_side_i ? half_i[site].low : half_i[site].high;
      pair_max = '0;
      other_max = '0;
      all_max = '0;

      case (CentreIndex)
        0: begin
          fixed.strict = max_total(wide_i[5][site].max9, half_strict);
          fixed.loose = max_total(wide_i[3][site].max9, half_loose);
          pair_max = max_total(run_max_i[site].rows_0_2, run_max_i[site].rows_6_8);
          moving.strict = row_upper_i[0] ? pair_max :
              row_upper_i[6] ? run_max_i[site].rows_6_8 : '0;
          moving.loose = !row_upper_i[6] ? pair_max :
              !row_upper_i[0] ? run_max_i[site].rows_0_2 : '0;
        end
        1: begin
          fixed.strict = half_strict;
          fixed.loose = max_total(run_max_i[site].rows_3_4, half_loose);
          pair_max = max_total(run_max_i[site].rows_6_8, wide_i[9][site].max9);
          other_max = max_total(run_max_i[site].rows_1_2, wide_i[9][site].max9);
          all_max = max_total(run_max_i[site].rows_1_2, pair_max);
          moving.strict = row_upper_i[1] ? all_max : row_upper_i[9] ? pair_max :
              row_upper_i[6] ? run_max_i[site].rows_6_8 : '0;
          moving.loose = !row_upper_i[6] ? all_max : !row_upper_i[9] ? other_max :
              !row_upper_i[1] ? run_max_i[site].rows_1_2 : '0;
        end
        default: begin
          fixed.strict = max_total(run_max_i[site].rows_7_8, half_strict);
          fixed.loose = half_loose;
          pair_max = max_total(wide_i[2][site].max9, run_max_i[site].rows_3_5);
          other_max = max_total(wide_i[2][site].max9, run_max_i[site].rows_9_10);
          all_max = max_total(pair_max, run_max_i[site].rows_9_10);
          moving.strict = row_upper_i[3] ? all_max : row_upper_i[2] ? other_max :
              row_upper_i[9] ? run_max_i[site].rows_9_10 : '0;
          moving.loose = !row_upper_i[9] ? all_max : !row_upper_i[2] ? pair_max :
              !row_upper_i[3] ? run_max_i[site].rows_3_5 : '0;
        end
      endcase

      partial[site].t9_strict = max_total(fixed.strict, moving.strict);
      partial[site].t9_loose = max_total(fixed.loose, moving.loose);

      partial[site].t_3x3 = Sum3Width'(row3_i[Centre-1][site].t_sum) +
          Sum3Width'(row3_i[Centre][site].t_sum) + Sum3Width'(row3_i[Centre+1][site].t_sum);

      partial[site].t_9x9 = shared_i[site].sum9 + sum9_t'(wide_i[OwnSumFirst][site].sum9) +
          sum9_t'(wide_i[OwnSumSecond][site].sum9);
      partial[site].t_5x5 = shared_i[site].sum5 + sum5_t'(sum5_i[Own5First][site]) +
          sum5_t'(sum5_i[Own5Second][site]);
      partial[site].t9_sat = shared_i[site].sat9 || wide_i[OwnSumFirst][site].sat9 ||
          wide_i[OwnSumSecond][site].sat9;
    end
  end

  partial_t [CoreColumns-1:0] partial_q;
  logic below_upper_q;
  logic above_upper_q;
  logic eta_side_q;

  always_ff @(posedge clk_i) begin
    partial_q <= partial;
    below_upper_q <= row_upper_i[Centre-1];
    above_upper_q <= row_upper_i[Centre+1];
    eta_side_q <= eta_side_i;
  end

  // Stage 3: class the 3 x 3 neighbours
  // Stage 3 reads the 3 x 3 rows from the line buffer one group after stage 2, so that the maxima
  // need no stage register. Only the row that the quadrant seam can reach takes its class from
  // the row mask.
  total_t [CoreColumns-1:0] t3_strict;
  total_t [CoreColumns-1:0] t3_loose;
  cal_t   [CoreColumns-1:0] e3_strict;
  cal_t   [CoreColumns-1:0] e3_loose;

  always_comb begin
    for (int site = 0; site < CoreColumns; site++) begin
      int column;
      total_t t_strict;
      total_t t_loose;
      cal_t e_strict;
      cal_t e_loose;
      total_t t_below;
      total_t t_above;
      cal_t e_below;
      cal_t e_above;

      column   = site + int'(CoreColumnFirst);
      t_strict = eta_side_q ? centre_tower[column+1].total : centre_tower[column-1].total;
      t_loose  = eta_side_q ? centre_tower[column-1].total : centre_tower[column+1].total;
      e_strict = eta_side_q ? centre_tower[column+1].ecal : centre_tower[column-1].ecal;
      e_loose  = eta_side_q ? centre_tower[column-1].ecal : centre_tower[column+1].ecal;
      t_below  = row3_i[CentreLate-1][site].t_max;
      t_above  = row3_i[CentreLate+1][site].t_max;
      e_below  = row3_i[CentreLate-1][site].e_max;
      e_above  = row3_i[CentreLate+1][site].e_max;

      case (CentreIndex)
        0: begin
          t3_strict[site] = max_total(t_above, t_strict);
          t3_loose[site]  = max_total(t_below, t_loose);
          e3_strict[site] = max_cal(e_above, e_strict);
          e3_loose[site]  = max_cal(e_below, e_loose);
        end
        1: begin
          t3_strict[site] = max_total(t_strict, above_upper_q ? t_above : '0);
          t3_loose[site]  = max_total(max_total(t_below, t_loose), above_upper_q ? '0 : t_above);
          e3_strict[site] = max_cal(e_strict, keep_cal(e_above, above_upper_q));
          e3_loose[site]  = max_cal(max_cal(e_below, e_loose), keep_cal(e_above, !above_upper_q));
        end
        default: begin
          t3_strict[site] = max_total(max_total(t_above, t_strict), below_upper_q ? t_below : '0);
          t3_loose[site]  = max_total(t_loose, below_upper_q ? '0 : t_below);
          e3_strict[site] = max_cal(max_cal(e_above, e_strict), keep_cal(e_below, below_upper_q));
          e3_loose[site]  = max_cal(e_loose, keep_cal(e_below, !below_upper_q));
        end
      endcase
    end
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

      site_o[site].t_centre <= centre_tower[column].total;
      site_o[site].e_centre <= centre_tower[column].ecal;
      site_o[site].t_3x3 <= partial_q[site].t_3x3;
      site_o[site].t_5x5 <= partial_q[site].t_5x5;
      site_o[site].t_9x9 <= partial_q[site].t_9x9;
      site_o[site].e_3x3 <= e_sum;
      site_o[site].h_3x3 <= Hcal3Width'(partial_q[site].t_3x3 - Sum3Width'(e_sum));
      site_o[site].e_strip <= StripWidth'(held_sum[column].e_sum);
      site_o[site].t9_max_strict <= partial_q[site].t9_strict;
      site_o[site].t9_max_loose <= partial_q[site].t9_loose;
      site_o[site].e3_max_strict <= e3_strict[site];
      site_o[site].e3_max_loose <= e3_loose[site];
      site_o[site].t3_max_strict <= t3_strict[site];
      site_o[site].t3_max_loose <= t3_loose[site];
      site_o[site].t9_sat <= partial_q[site].t9_sat;
      site_o[site].t3_sat <= held_sum[column-1].sat || held_sum[column].sat ||
          held_sum[column+1].sat;
      site_o[site].e3_sat <= held_sum[column-1].ecal_sat || held_sum[column].ecal_sat ||
          held_sum[column+1].ecal_sat;
    end
  end

endmodule
