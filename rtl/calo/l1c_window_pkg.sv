// Window engine definitions

package l1c_window_pkg;
  import l1c_pkg::*;

  // Window geometry
  localparam int unsigned JetRadius = 4;
  localparam int unsigned SpanColumns = Columns + JetRadius;
  localparam int unsigned BufferGroups = 3;
  localparam int unsigned BufferRows = 8;
  localparam int unsigned WindowRows = BufferRows + RowsPerGroup;
  localparam int unsigned PhiKeyWidth = 7;

  // Row sum widths
  localparam int unsigned PairSumWidth = TowerSumWidth + 1;
  localparam int unsigned QuadSumWidth = TowerSumWidth + 2;
  localparam int unsigned Row3SumWidth = TowerSumWidth + 2;
  localparam int unsigned Row5SumWidth = TowerSumWidth + 3;
  localparam int unsigned Row8SumWidth = TowerSumWidth + 3;
  localparam int unsigned Row9SumWidth = TowerSumWidth + 4;
  localparam int unsigned EcalRowSumWidth = CalWidth + 2;

  typedef logic [TowerSumWidth-1:0] total_t;
  typedef logic [CalWidth-1:0] cal_t;

  // Arriving row after the row stages, one entry per core column c
  typedef struct packed {
    total_t                     max8;         // T max over c-4..c+3
    total_t                     max_low;      // T max over c-4..c-1
    total_t                     max_high;     // T max over c+1..c+4
    total_t                     max3;         // T max over c-1..c+1
    total_t                     total_left;
    total_t                     total;
    total_t                     total_right;
    total_t                     total_far;    // T at c+4
    logic [Row8SumWidth-1:0]    sum8;         // T over c-4..c+3
    logic [Row5SumWidth-1:0]    sum5;
    logic [Row3SumWidth-1:0]    sum3;
    cal_t                       ecal_left;
    cal_t                       ecal;
    cal_t                       ecal_right;
    cal_t                       ecal_max3;
    logic [EcalRowSumWidth-1:0] ecal_sum3;
    logic [EcalRowSumWidth-1:0] hcal_sum3;
    logic                       sat9;
    logic                       sat3;
    logic                       ecal_sat3;
  } row_site_t;

  // Completed row in the line buffer
  typedef struct packed {
    total_t                     max9;
    total_t                     max_low;
    total_t                     max_high;
    total_t                     max3;
    total_t                     total_left;
    total_t                     total;
    total_t                     total_right;
    logic [Row9SumWidth-1:0]    sum9;
    logic [Row5SumWidth-1:0]    sum5;
    logic [Row3SumWidth-1:0]    sum3;
    cal_t                       ecal_left;
    cal_t                       ecal;
    cal_t                       ecal_right;
    cal_t                       ecal_max3;
    logic [EcalRowSumWidth-1:0] ecal_sum3;
    logic [EcalRowSumWidth-1:0] hcal_sum3;
    logic                       sat9;
    logic                       sat3;
    logic                       ecal_sat3;
  } row_done_t;

  // One site of the site bus
  typedef struct packed {
    total_t                t_centre;
    cal_t                  e_centre;
    logic [Sum3Width-1:0]  t_3x3;
    logic [Sum5Width-1:0]  t_5x5;
    logic [Sum9Width-1:0]  t_9x9;
    logic [Ecal3Width-1:0] e_3x3;
    logic [Hcal3Width-1:0] h_3x3;
    logic [StripWidth-1:0] e_strip;
    total_t                t9_max_strict;
    total_t                t9_max_loose;
    cal_t                  e3_max_strict;
    cal_t                  e3_max_loose;
    total_t                t3_max_strict;
    total_t                t3_max_loose;
    logic                  t9_sat;
    logic                  t3_sat;
    logic                  e3_sat;
  } site_t;

  function automatic total_t max_total(total_t a, total_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic cal_t max_cal(cal_t a, cal_t b);
    return (a > b) ? a : b;
  endfunction

  // Complete a row for the line buffer
  function automatic row_done_t complete_row(row_site_t site);
    row_done_t done;
    done.max9        = max_total(site.max8, site.total_far);
    done.max_low     = site.max_low;
    done.max_high    = site.max_high;
    done.max3        = site.max3;
    done.total_left  = site.total_left;
    done.total       = site.total;
    done.total_right = site.total_right;
    done.sum9        = Row9SumWidth'(site.sum8) + Row9SumWidth'(site.total_far);
    done.sum5        = site.sum5;
    done.sum3        = site.sum3;
    done.ecal_left   = site.ecal_left;
    done.ecal        = site.ecal;
    done.ecal_right  = site.ecal_right;
    done.ecal_max3   = site.ecal_max3;
    done.ecal_sum3   = site.ecal_sum3;
    done.hcal_sum3   = site.hcal_sum3;
    done.sat9        = site.sat9;
    done.sat3        = site.sat3;
    done.ecal_sat3   = site.ecal_sat3;
    return done;
  endfunction

  // Global phi key of a chip row
  function automatic logic [PhiKeyWidth-1:0] phi_key(int row, logic [1:0] quadrant);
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
