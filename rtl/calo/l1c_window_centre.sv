// Window column stages for one centre row

module l1c_window_centre
  import l1c_pkg::*;
  import l1c_window_pkg::*;
#(
    parameter int unsigned CentreIndex = 0
) (
    input  logic                                          clk_i,
    input  row_done_t [  BufferRows-1:0][CoreColumns-1:0] buffer_i,
    input  row_site_t [RowsPerGroup-1:0][CoreColumns-1:0] arriving_i,
    input  logic      [  WindowRows-1:0]                  row_valid_i,
    input  logic      [  WindowRows-1:0]                  row_upper_i,
    input  logic                                          eta_side_i,
    output site_t     [ CoreColumns-1:0]                  site_o
);

  // Window rows of this centre: CentreIndex to CentreIndex + 8, centre in the middle
  localparam int unsigned Centre = CentreIndex + JetRadius;
  localparam int unsigned WindowFirst = CentreIndex;
  localparam int unsigned WindowLast = CentreIndex + 2 * JetRadius;
  localparam int unsigned Leaves = 16;
  localparam int unsigned Partials = 4;
  localparam int unsigned Row5Partials = 2;

  typedef logic [Sum9Width-1:0] sum9_t;
  typedef logic [Sum5Width-1:0] sum5_t;

  // Partial results between the two column stages
  typedef struct packed {
    total_t [Partials-1:0]    t9_strict;
    total_t [Partials-1:0]    t9_loose;
    sum9_t [Partials-1:0]     t9_sum;
    sum5_t [Row5Partials-1:0] t5_sum;
    total_t                   t_centre;
    cal_t                     e_centre;
    logic [Sum3Width-1:0]     t_3x3;
    logic [Ecal3Width-1:0]    e_3x3;
    logic [Hcal3Width-1:0]    h_3x3;
    logic [StripWidth-1:0]    e_strip;
    cal_t                     e3_strict;
    cal_t                     e3_loose;
    total_t                   t3_strict;
    total_t                   t3_loose;
    logic                     t9_sat;
    logic                     t3_sat;
    logic                     e3_sat;
  } partial_t;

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

  // Stage 2: mask the window rows and reduce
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
      cal_t ecal_high;
      cal_t ecal_low;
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

      // Line buffer rows of the 9 x 9 window
      for (int row = WindowFirst; row <= WindowLast; row++) begin
        if (row < BufferRows) begin
          if (row_valid_i[row]) begin
            sum_leaf[sum_count] = Sum9Width'(buffer_i[row][site].sum9);
            partial[site].t9_sat |= buffer_i[row][site].sat9;
          end
          sum_count++;
          if (row != Centre) begin
            value = row_valid_i[row] ? buffer_i[row][site].max9 : '0;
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
          sum_leaf[sum_count+1] = Sum9Width'(arriving_i[row-BufferRows][site].total_far);
          partial[site].t9_sat |= arriving_i[row-BufferRows][site].sat9;
        end
        sum_count += 2;
        for (int part = 0; part < 2; part++) begin
          if (part == 0) begin
            value = arriving_i[row-BufferRows][site].max8;
          end else begin
            value = arriving_i[row-BufferRows][site].total_far;
          end
          value = row_valid_i[row] ? value : '0;
          strict_leaf[max_count] = row_upper_i[row] ? value : '0;
          loose_leaf[max_count] = row_upper_i[row] ? '0 : value;
          max_count++;
        end
      end

      // Centre row halves along eta
      high = buffer_i[Centre][site].max_high;
      low  = buffer_i[Centre][site].max_low;
      if (row_valid_i[Centre]) begin
        strict_leaf[max_count] = eta_side_i ? high : low;
        loose_leaf[max_count]  = eta_side_i ? low : high;
      end

      partial[site].t9_strict = max_quarter(strict_leaf);
      partial[site].t9_loose = max_quarter(loose_leaf);
      partial[site].t9_sum = sum_quarter(sum_leaf);

      // Rows of the 5 x 5 window
      for (int row = Centre - 2; row <= Centre + 2; row++) begin
        if (row < BufferRows) begin
          row5[row5_count] = row_valid_i[row] ? Sum5Width'(buffer_i[row][site].sum5) : '0;
        end else begin
          row5[row5_count] = row_valid_i[row] ?
              Sum5Width'(arriving_i[row-BufferRows][site].sum5) : '0;
        end
        row5_count++;
      end
      partial[site].t5_sum[0] = (row5[0] + row5[1]) + (row5[2] + row5[3]);
      partial[site].t5_sum[1] = row5[4];

      // Rows of the 3 x 3 window, all in the line buffer
      for (int row = Centre - 1; row <= Centre + 1; row++) begin
        if (row_valid_i[row]) begin
          partial[site].t_3x3 += Sum3Width'(buffer_i[row][site].sum3);
          partial[site].e_3x3 += Ecal3Width'(buffer_i[row][site].ecal_sum3);
          partial[site].h_3x3 += Hcal3Width'(buffer_i[row][site].hcal_sum3);
          partial[site].e_strip += StripWidth'(buffer_i[row][site].ecal);
          partial[site].t3_sat |= buffer_i[row][site].sat3;
          partial[site].e3_sat |= buffer_i[row][site].ecal_sat3;
          if (row != Centre) begin
            if (row_upper_i[row]) begin
              partial[site].t3_strict =
                  max_total(partial[site].t3_strict, buffer_i[row][site].max3);
              partial[site].e3_strict =
                  max_cal(partial[site].e3_strict, buffer_i[row][site].ecal_max3);
            end else begin
              partial[site].t3_loose = max_total(partial[site].t3_loose, buffer_i[row][site].max3);
              partial[site].e3_loose =
                  max_cal(partial[site].e3_loose, buffer_i[row][site].ecal_max3);
            end
          end
        end
      end

      // Centre neighbours along eta for the 3 x 3 maxima
      high = buffer_i[Centre][site].total_right;
      low = buffer_i[Centre][site].total_left;
      ecal_high = buffer_i[Centre][site].ecal_right;
      ecal_low = buffer_i[Centre][site].ecal_left;
      if (row_valid_i[Centre]) begin
        partial[site].t3_strict = max_total(partial[site].t3_strict, eta_side_i ? high : low);
        partial[site].t3_loose = max_total(partial[site].t3_loose, eta_side_i ? low : high);
        partial[site].e3_strict =
            max_cal(partial[site].e3_strict, eta_side_i ? ecal_high : ecal_low);
        partial[site].e3_loose = max_cal(partial[site].e3_loose, eta_side_i ? ecal_low : ecal_high);
      end

      partial[site].t_centre = buffer_i[Centre][site].total;
      partial[site].e_centre = buffer_i[Centre][site].ecal;
    end
  end

  partial_t [CoreColumns-1:0] partial_q;

  always_ff @(posedge clk_i) begin
    partial_q <= partial;
  end

  // Stage 3: finish the 9 x 9 and 5 x 5 results
  always_ff @(posedge clk_i) begin
    for (int site = 0; site < CoreColumns; site++) begin
      site_o[site].t_centre <= partial_q[site].t_centre;
      site_o[site].e_centre <= partial_q[site].e_centre;
      site_o[site].t_3x3 <= partial_q[site].t_3x3;
      site_o[site].t_5x5 <= partial_q[site].t5_sum[0] + partial_q[site].t5_sum[1];
      site_o[site].t_9x9 <= (partial_q[site].t9_sum[0] + partial_q[site].t9_sum[1]) +
          (partial_q[site].t9_sum[2] + partial_q[site].t9_sum[3]);
      site_o[site].e_3x3 <= partial_q[site].e_3x3;
      site_o[site].h_3x3 <= partial_q[site].h_3x3;
      site_o[site].e_strip <= partial_q[site].e_strip;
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
      site_o[site].e3_max_strict <= partial_q[site].e3_strict;
      site_o[site].e3_max_loose <= partial_q[site].e3_loose;
      site_o[site].t3_max_strict <= partial_q[site].t3_strict;
      site_o[site].t3_max_loose <= partial_q[site].t3_loose;
      site_o[site].t9_sat <= partial_q[site].t9_sat;
      site_o[site].t3_sat <= partial_q[site].t3_sat;
      site_o[site].e3_sat <= partial_q[site].e3_sat;
    end
  end

endmodule
