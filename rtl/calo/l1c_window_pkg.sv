// Window engine definitions

package l1c_window_pkg;
  import l1c_pkg::*;

  // Window geometry
  localparam int unsigned JetRadius = 4;
  localparam int unsigned SpanColumns = Columns + JetRadius;
  localparam int unsigned BufferRows = 8;
  localparam int unsigned WindowRows = BufferRows + RowsPerGroup;
  localparam int unsigned PhiKeyWidth = 7;

  // First line buffer row and column of each kind of entry
  localparam int unsigned Row5First = JetRadius - 2;
  localparam int unsigned TowerRowFirst = JetRadius - 1;
  localparam int unsigned CentreRowFirst = JetRadius;
  localparam int unsigned EdgeColumn = CoreColumnFirst - 1;

  // First line buffer rows that stage 3 reads, one group after stage 2
  localparam int unsigned Row3LateFirst = TowerRowFirst - RowsPerGroup;
  localparam int unsigned CentreLateFirst = CentreRowFirst - RowsPerGroup;

  // Row sum widths
  localparam int unsigned PairSumWidth = TowerSumWidth + 1;
  localparam int unsigned Row3SumWidth = TowerSumWidth + 2;
  localparam int unsigned QuadSumWidth = TowerSumWidth + 2;
  localparam int unsigned Row5SumWidth = TowerSumWidth + 3;
  localparam int unsigned Row9SumWidth = TowerSumWidth + 4;

  typedef logic [TowerSumWidth-1:0] total_t;
  typedef logic [CalWidth-1:0] cal_t;
  typedef logic [Row3SumWidth-1:0] row3_sum_t;
  typedef logic [Row5SumWidth-1:0] row5_sum_t;
  typedef logic [Sum9Width-1:0] sum9_t;
  typedef logic [Sum5Width-1:0] sum5_t;

  // One tower of a row
  typedef struct packed {
    total_t total;
    cal_t   ecal;
    logic   sat;
    logic   ecal_sat;
  } column_t;

  // ECAL part of one tower
  typedef struct packed {
    cal_t ecal;
    logic sat;
    logic ecal_sat;
  } tower_ecal_t;

  // Arriving row after the row stages, one entry per core column c
  typedef struct packed {
    total_t                  half_low;   // T max over c-4..c-1
    total_t                  half_high;  // T max over c+1..c+4
    total_t                  t3_max;     // T max over c-1..c+1
    cal_t                    e3_max;     // ECAL max over c-1..c+1
    row3_sum_t               sum3;
    total_t                  max9;
    logic [Row9SumWidth-1:0] sum9;
    row5_sum_t               sum5;
    logic                    sat9;
  } row_site_t;

  // Centre row halves of one site
  typedef struct packed {
    total_t low;
    total_t high;
  } half_t;

  // Nine-wide sum of a completed row
  typedef struct packed {
    logic [Row9SumWidth-1:0] sum9;
    logic                    sat9;
  } row_sum9_t;

  // Three-wide maxima of one 3 x 3 row of a site
  typedef struct packed {
    total_t t_max;
    cal_t   e_max;
  } row3_max_t;

  // Window rows shared between centres
  localparam int unsigned Centres = RowsPerGroup;

  // Strict and loose maxima of a row set, classed as seen from one centre
  typedef struct packed {
    total_t strict;
    total_t loose;
  } class_max_t;

  // Row maxima of one site, by runs of window rows that never straddle the quadrant seam
  // The seam falls before window rows 0, 3, 6 and 9 only, because it lies before chip row 4 or 22
  // and a beat brings three rows starting at a multiple of three.
  typedef struct packed {
    total_t rows_0_2;
    total_t rows_1_2;
    total_t rows_3_4;
    total_t rows_3_5;
    total_t rows_6_8;
    total_t rows_7_8;
    total_t rows_9_10;
  } run_max_t;

  // Site fields of the 9 x 9 and 5 x 5 sums
  typedef struct packed {
    sum9_t t_9x9;
    sum5_t t_5x5;
    logic  t9_sat;
  } sum9_site_t;

  // Site fields of the 3 x 3 sums
  typedef struct packed {
    cal_t                  e_centre;
    logic [Sum3Width-1:0]  t_3x3;
    logic [Ecal3Width-1:0] e_3x3;
    logic [Hcal3Width-1:0] h_3x3;
    logic [StripWidth-1:0] e_strip;
    logic                  t3_sat;
    logic                  e3_sat;
  } sum3_site_t;

  // Site fields of the centre tower and the 3 x 3 maxima
  typedef struct packed {
    total_t t_centre;
    total_t t3_max_strict;
    total_t t3_max_loose;
    cal_t   e3_max_strict;
    cal_t   e3_max_loose;
  } max3_site_t;

  function automatic total_t max_total(total_t a, total_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic cal_t max_cal(cal_t a, cal_t b);
    return (a > b) ? a : b;
  endfunction

  // Global phi key of a chip row
  function automatic logic [PhiKeyWidth-1:0] phi_key(int row, quadrant_t quadrant);
    int key;
    key = int'(CoreRows) * int'(quadrant) + row - int'(CoreRowFirst);
    if (key < 0) begin
      key = key + int'(GlobalPhiPositions);
    end else if (key >= int'(GlobalPhiPositions)) begin
      key = key - int'(GlobalPhiPositions);
    end
    return PhiKeyWidth'(key);
  endfunction

endpackage
