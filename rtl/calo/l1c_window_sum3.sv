// Window 3 x 3 sums

module l1c_window_sum3
  import l1c_pkg::*;
  import l1c_window_pkg::*;
(
    input logic clk_i,
    input row3_sum_t [RowsPerGroup-1:0][CoreColumns-1:0] sum3_i,
    input tower_ecal_t [RowsPerGroup-1:0][Columns-1:EdgeColumn] tower_i,
    output cal_t [Centres-1:0][Columns-1:EdgeColumn] centre_ecal_o,
    output sum3_site_t [Centres-1:0][CoreColumns-1:0] site_o
);

  localparam int unsigned NewestRow = BufferRows - RowsPerGroup;
  localparam int unsigned CalColumnSumWidth = CalWidth + 2;

  // Reject a window shape the row sets below were not drawn for
  if (JetRadius != 4 || RowsPerGroup != 3 || BufferRows != 8) begin : g_shape
    $error("l1c_window_sum3: row sets need a nine-row window and three centre rows");
  end

  // Line buffer by window row
  // Stage 3 reads the centre row towers one group after stage 2, so the towers are held from
  // row 1 and the 3 x 3 row sums, which only stage 2 reads, from row 3.
  row3_sum_t [BufferRows-1:TowerRowFirst][CoreColumns-1:0] held_sum3_q;
  tower_ecal_t [BufferRows-1:CentreLateFirst][Columns-1:EdgeColumn] held_tower_q;

  always_ff @(posedge clk_i) begin
    // Move the held rows up by one group
    for (int row = TowerRowFirst; row + RowsPerGroup < BufferRows; row++) begin
      held_sum3_q[row] <= held_sum3_q[row+RowsPerGroup];
    end
    for (int row = CentreLateFirst; row + RowsPerGroup < BufferRows; row++) begin
      held_tower_q[row] <= held_tower_q[row+RowsPerGroup];
    end

    // Load the arriving group as the newest rows
    for (int row = 0; row < RowsPerGroup; row++) begin
      held_sum3_q[NewestRow+row]  <= sum3_i[row];
      held_tower_q[NewestRow+row] <= tower_i[row];
    end
  end

  // Stage 2: 3 x 3 T sums of each centre
  logic [Centres-1:0][CoreColumns-1:0][Sum3Width-1:0] t_3x3;
  logic [Centres-1:0][CoreColumns-1:0][Sum3Width-1:0] t_3x3_q;

  always_comb begin
    for (int centre = 0; centre < Centres; centre++) begin
      for (int site = 0; site < CoreColumns; site++) begin
        t_3x3[centre][site] = Sum3Width'(held_sum3_q[CentreRowFirst+centre-1][site]) +
            Sum3Width'(held_sum3_q[CentreRowFirst+centre][site]) +
            Sum3Width'(held_sum3_q[CentreRowFirst+centre+1][site]);
      end
    end
  end

  // Stage 2: ECAL column sums of the 3 x 3 windows
  // Centres 0 and 1 both read rows 4 and 5, and centres 1 and 2 both read rows 5 and 6.
  typedef struct packed {
    logic [CalColumnSumWidth-1:0] e_sum;
    logic                         sat;
    logic                         ecal_sat;
  } column_sum_t;

  function automatic column_sum_t add_column(column_sum_t a, column_sum_t b);
    column_sum_t result;
    result.e_sum = a.e_sum + b.e_sum;
    result.sat = a.sat || b.sat;
    result.ecal_sat = a.ecal_sat || b.ecal_sat;
    return result;
  endfunction

  function automatic column_sum_t widen(tower_ecal_t tower);
    column_sum_t result;
    result.e_sum = CalColumnSumWidth'(tower.ecal);
    result.sat = tower.sat;
    result.ecal_sat = tower.ecal_sat;
    return result;
  endfunction

  column_sum_t [Columns-1:EdgeColumn] pair_low;
  column_sum_t [Columns-1:EdgeColumn] pair_high;
  column_sum_t [Centres-1:0][Columns-1:EdgeColumn] column_sum;
  column_sum_t [Centres-1:0][Columns-1:EdgeColumn] column_sum_q;

  always_comb begin
    for (int column = EdgeColumn; column < Columns; column++) begin
      pair_low[column] = add_column(widen(held_tower_q[4][column]), widen(held_tower_q[5][column]));
      pair_high[column] =
          add_column(widen(held_tower_q[5][column]), widen(held_tower_q[6][column]));
      column_sum[0][column] = add_column(widen(held_tower_q[3][column]), pair_low[column]);
      column_sum[1][column] = add_column(pair_low[column], widen(held_tower_q[6][column]));
      column_sum[2][column] = add_column(pair_high[column], widen(held_tower_q[7][column]));
    end
  end

  always_ff @(posedge clk_i) begin
    t_3x3_q <= t_3x3;
    column_sum_q <= column_sum;
  end

  // Centre row ECAL in stage 3, for the 3 x 3 maxima
  always_comb begin
    for (int centre = 0; centre < Centres; centre++) begin
      for (int column = EdgeColumn; column < Columns; column++) begin
        centre_ecal_o[centre][column] = held_tower_q[CentreLateFirst+centre][column].ecal;
      end
    end
  end

  // Stage 3: add across the 3 x 3 ECAL columns
  // The HCAL sum is taken as the T sum less the ECAL sum, because every tower total is exactly
  // its ECAL plus its HCAL value.
  for (genvar centre = 0; centre < Centres; centre++) begin : g_centre
    // Stage 3 reads one column past the chip edge, which holds zero
    column_sum_t [Columns:EdgeColumn] held_sum;

    assign held_sum = {column_sum_t'('0), column_sum_q[centre]};

    always_ff @(posedge clk_i) begin
      for (int site = 0; site < CoreColumns; site++) begin
        int column;
        logic [Ecal3Width-1:0] e_sum;

        column = site + int'(CoreColumnFirst);
        e_sum = Ecal3Width'(held_sum[column-1].e_sum) + Ecal3Width'(held_sum[column].e_sum) +
            Ecal3Width'(held_sum[column+1].e_sum);

        site_o[centre][site].e_centre <= held_tower_q[CentreLateFirst+centre][column].ecal;
        site_o[centre][site].t_3x3 <= t_3x3_q[centre][site];
        site_o[centre][site].e_3x3 <= e_sum;
        site_o[centre][site].h_3x3 <= Hcal3Width'(t_3x3_q[centre][site] - Sum3Width'(e_sum));
        site_o[centre][site].e_strip <= StripWidth'(held_sum[column].e_sum);
        site_o[centre][site].t3_sat <= held_sum[column-1].sat || held_sum[column].sat ||
            held_sum[column+1].sat;
        site_o[centre][site].e3_sat <= held_sum[column-1].ecal_sat ||
            held_sum[column].ecal_sat || held_sum[column+1].ecal_sat;
      end
    end
  end

endmodule
