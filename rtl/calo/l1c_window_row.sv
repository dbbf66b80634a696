// Window row stages

module l1c_window_row
  import l1c_pkg::*;
  import l1c_window_pkg::*;
(
    input  logic                         clk_i,
    input  cal_tower_t [    Columns-1:0] tower_i,
    output row_site_t  [CoreColumns-1:0] site_o,
    output column_t    [    Columns-1:0] column_o
);

  localparam int unsigned Quads = Columns + 1;
  localparam int unsigned Pairs = Quads + 2;

  typedef logic [PairSumWidth-1:0] pair_sum_t;
  typedef logic [QuadSumWidth-1:0] quad_sum_t;

  // Tower totals
  total_t [Columns-1:0] total;

  always_comb begin
    for (int column = 0; column < Columns; column++) begin
      total[column] = total_t'(tower_i[column].ecal) + total_t'(tower_i[column].hcal);
    end
  end

  // Stage 0: towers
  column_t [Columns-1:0] column_q;

  always_ff @(posedge clk_i) begin
    for (int column = 0; column < Columns; column++) begin
      column_q[column].total <= total[column];
      column_q[column].ecal <= tower_i[column].ecal;
      column_q[column].sat <= tower_i[column].ecal_sat || tower_i[column].hcal_sat;
      column_q[column].ecal_sat <= tower_i[column].ecal_sat;
    end
  end

  // Stage 1: pairs, quads, nine-wide, five-wide and three-wide partials, zero past column 31
  total_t    [SpanColumns-1:0] held_total;
  cal_t      [SpanColumns-1:0] held_ecal;
  logic      [SpanColumns-1:0] held_sat;
  total_t    [      Pairs-1:0] pair_max;
  pair_sum_t [      Pairs-1:0] pair_sum;
  total_t    [      Quads-1:0] quad_max;
  quad_sum_t [      Quads-1:0] quad_sum;

  always_comb begin
    held_total = '0;
    held_ecal  = '0;
    held_sat   = '0;
    for (int column = 0; column < Columns; column++) begin
      held_total[column] = column_q[column].total;
      held_ecal[column]  = column_q[column].ecal;
      held_sat[column]   = column_q[column].sat;
    end
    for (int column = 0; column < Pairs; column++) begin
      pair_max[column] = max_total(held_total[column], held_total[column+1]);
      pair_sum[column] = pair_sum_t'(held_total[column]) + pair_sum_t'(held_total[column+1]);
    end
    for (int column = 0; column < Quads; column++) begin
      quad_max[column] = max_total(pair_max[column], pair_max[column+2]);
      quad_sum[column] = quad_sum_t'(pair_sum[column]) + quad_sum_t'(pair_sum[column+2]);
    end
  end

  // ECAL pairs start at even offsets from the first core column, so each pair serves two sites
  cal_t [CoreColumns-1:0] e3_max;

  always_comb begin
    for (int site = 0; site < CoreColumns; site++) begin
      int column;
      column = site + CoreColumnFirst;
      if (site % 2 == 0) begin
        e3_max[site] =
            max_cal(held_ecal[column-1], max_cal(held_ecal[column], held_ecal[column+1]));
      end else begin
        e3_max[site] =
            max_cal(max_cal(held_ecal[column-1], held_ecal[column]), held_ecal[column+1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    column_o <= column_q;
    for (int site = 0; site < CoreColumns; site++) begin
      int column;
      column = site + CoreColumnFirst;
      site_o[site].t3_max <= max_total(pair_max[column-1], held_total[column+1]);
      site_o[site].e3_max <= e3_max[site];
      site_o[site].sum3 <= Row3SumWidth'(pair_sum[column-1]) + Row3SumWidth'(held_total[column+1]);
      site_o[site].half_low <= quad_max[column-JetRadius];
      site_o[site].half_high <= quad_max[column+1];
      site_o[site].max9 <= max_total(
          quad_max[column-JetRadius], max_total(held_total[column], quad_max[column+1])
      );
      site_o[site].sum9 <= Row9SumWidth'(quad_sum[column-JetRadius]) +
          Row9SumWidth'(quad_sum[column]) + Row9SumWidth'(held_total[column+JetRadius]);
      site_o[site].sum5 <= Row5SumWidth'(quad_sum[column-2]) + Row5SumWidth'(held_total[column+2]);
      site_o[site].sat9 <= |held_sat[column+JetRadius-:2*JetRadius+1];
    end
  end

endmodule
