// Window row stages

module l1c_window_row
  import l1c_pkg::*;
  import l1c_window_pkg::*;
(
    input  logic                         clk_i,
    input  cal_tower_t [    Columns-1:0] tower_i,
    output row_site_t  [CoreColumns-1:0] site_o
);

  localparam int unsigned Pairs = SpanColumns - 1;
  localparam int unsigned Quads = SpanColumns - 3;
  localparam int unsigned EcalColumns = CoreColumns + 2;

  typedef logic [PairSumWidth-1:0] pair_sum_t;
  typedef logic [QuadSumWidth-1:0] quad_sum_t;

  // Pad the row with zero towers past column 31
  total_t [SpanColumns-1:0] total;
  cal_t   [SpanColumns-1:0] ecal;
  cal_t   [SpanColumns-1:0] hcal;
  logic   [SpanColumns-1:0] sat;
  logic   [SpanColumns-1:0] ecal_sat;

  always_comb begin
    for (int column = 0; column < Columns; column++) begin
      ecal[column] = tower_i[column].ecal;
      hcal[column] = tower_i[column].hcal;
      total[column] = total_t'(tower_i[column].ecal) + total_t'(tower_i[column].hcal);
      sat[column] = tower_i[column].ecal_sat || tower_i[column].hcal_sat;
      ecal_sat[column] = tower_i[column].ecal_sat;
    end
    for (int column = Columns; column < SpanColumns; column++) begin
      ecal[column] = '0;
      hcal[column] = '0;
      total[column] = '0;
      sat[column] = 1'b0;
      ecal_sat[column] = 1'b0;
    end
  end

  // Stage 0: pair maxima and sums, ECAL and HCAL triples, saturation
  total_t    [SpanColumns-1:0]                      total_q;
  total_t    [      Pairs-1:0]                      pair_max_q;
  pair_sum_t [      Pairs-1:0]                      pair_sum_q;
  cal_t      [EcalColumns-1:0]                      ecal_q;
  cal_t      [CoreColumns-1:0]                      ecal_max3_q;
  logic      [CoreColumns-1:0][EcalRowSumWidth-1:0] ecal_sum3_q;
  logic      [CoreColumns-1:0][EcalRowSumWidth-1:0] hcal_sum3_q;
  logic      [CoreColumns-1:0]                      sat9_q;
  logic      [CoreColumns-1:0]                      sat3_q;
  logic      [CoreColumns-1:0]                      ecal_sat3_q;

  always_ff @(posedge clk_i) begin
    total_q <= total;
    for (int column = 0; column < Pairs; column++) begin
      pair_max_q[column] <= max_total(total[column], total[column+1]);
      pair_sum_q[column] <= pair_sum_t'(total[column]) + pair_sum_t'(total[column+1]);
    end
    for (int index = 0; index < EcalColumns; index++) begin
      ecal_q[index] <= ecal[CoreColumnFirst-1+index];
    end
    for (int site = 0; site < CoreColumns; site++) begin
      int column;
      column = site + CoreColumnFirst;
      ecal_max3_q[site] <= max_cal(max_cal(ecal[column-1], ecal[column]), ecal[column+1]);
      ecal_sum3_q[site] <= EcalRowSumWidth'(ecal[column-1]) + EcalRowSumWidth'(ecal[column]) +
          EcalRowSumWidth'(ecal[column+1]);
      hcal_sum3_q[site] <= EcalRowSumWidth'(hcal[column-1]) + EcalRowSumWidth'(hcal[column]) +
          EcalRowSumWidth'(hcal[column+1]);
      sat9_q[site] <= |sat[column+JetRadius-:2*JetRadius+1];
      sat3_q[site] <= |sat[column+1-:3];
      ecal_sat3_q[site] <= |ecal_sat[column+1-:3];
    end
  end

  // Stage 1: quads, eight-wide partials and the narrow sums
  total_t    [Quads-1:0] quad_max;
  quad_sum_t [Quads-1:0] quad_sum;

  always_comb begin
    for (int column = 0; column < Quads; column++) begin
      quad_max[column] = max_total(pair_max_q[column], pair_max_q[column+2]);
      quad_sum[column] = quad_sum_t'(pair_sum_q[column]) + quad_sum_t'(pair_sum_q[column+2]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int site = 0; site < CoreColumns; site++) begin
      int column;
      column = site + CoreColumnFirst;
      site_o[site].max8 <= max_total(quad_max[column-JetRadius], quad_max[column]);
      site_o[site].max_low <= quad_max[column-JetRadius];
      site_o[site].max_high <= quad_max[column+1];
      site_o[site].max3 <= max_total(pair_max_q[column-1], total_q[column+1]);
      site_o[site].total_left <= total_q[column-1];
      site_o[site].total <= total_q[column];
      site_o[site].total_right <= total_q[column+1];
      site_o[site].total_far <= total_q[column+JetRadius];
      site_o[site].sum8 <= Row8SumWidth'(quad_sum[column-JetRadius]) +
          Row8SumWidth'(quad_sum[column]);
      site_o[site].sum5 <= Row5SumWidth'(quad_sum[column-2]) + Row5SumWidth'(total_q[column+2]);
      site_o[site].sum3 <= Row3SumWidth'(pair_sum_q[column-1]) + Row3SumWidth'(total_q[column+1]);
      site_o[site].ecal_left <= ecal_q[site];
      site_o[site].ecal <= ecal_q[site+1];
      site_o[site].ecal_right <= ecal_q[site+2];
      site_o[site].ecal_max3 <= ecal_max3_q[site];
      site_o[site].ecal_sum3 <= ecal_sum3_q[site];
      site_o[site].hcal_sum3 <= hcal_sum3_q[site];
      site_o[site].sat9 <= sat9_q[site];
      site_o[site].sat3 <= sat3_q[site];
      site_o[site].ecal_sat3 <= ecal_sat3_q[site];
    end
  end

endmodule
