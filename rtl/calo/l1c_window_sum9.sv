// Window 9 x 9 and 5 x 5 sums

module l1c_window_sum9
  import l1c_pkg::*;
  import l1c_window_pkg::*;
(
    input logic clk_i,
    input row_sum9_t [RowsPerGroup-1:0][CoreColumns-1:0] wide_i,
    input row5_sum_t [RowsPerGroup-1:0][CoreColumns-1:0] sum5_i,
    output sum9_site_t [Centres-1:0][CoreColumns-1:0] site_o
);

  localparam int unsigned NewestRow = BufferRows - RowsPerGroup;

  // Reject a window shape the row sets below were not drawn for
  if (JetRadius != 4 || RowsPerGroup != 3 || BufferRows != 8) begin : g_shape
    $error("l1c_window_sum9: row sets need a nine-row window and three centre rows");
  end

  // Line buffer by window row
  row_sum9_t [BufferRows-1:0][CoreColumns-1:0] held_wide_q;
  row5_sum_t [BufferRows-1:Row5First][CoreColumns-1:0] held_sum5_q;

  always_ff @(posedge clk_i) begin
    // Move the held rows up by one group
    for (int row = 0; row + RowsPerGroup < BufferRows; row++) begin
      held_wide_q[row] <= held_wide_q[row+RowsPerGroup];
    end
    for (int row = Row5First; row + RowsPerGroup < BufferRows; row++) begin
      held_sum5_q[row] <= held_sum5_q[row+RowsPerGroup];
    end

    // Load the arriving group as the newest rows
    for (int row = 0; row < RowsPerGroup; row++) begin
      held_wide_q[NewestRow+row] <= wide_i[row];
      held_sum5_q[NewestRow+row] <= sum5_i[row];
    end
  end

  // Window rows, the held rows followed by the arriving group
  row_sum9_t [WindowRows-1:0][CoreColumns-1:0] wide_row;
  row5_sum_t [WindowRows-1:Row5First][CoreColumns-1:0] sum5_row;

  assign wide_row = {wide_i, held_wide_q};
  assign sum5_row = {sum5_i, held_sum5_q};

  // Stage 2: 9 x 9 sums over rows 2 to 8 and 5 x 5 sums over rows 4 to 6, which every centre reads
  sum9_t [CoreColumns-1:0] shared_sum9;
  sum5_t [CoreColumns-1:0] shared_sum5;
  logic  [CoreColumns-1:0] shared_sat9;

  always_comb begin
    for (int site = 0; site < CoreColumns; site++) begin
      shared_sum9[site] = sum9_t'(wide_row[2][site].sum9) + sum9_t'(wide_row[3][site].sum9) +
          sum9_t'(wide_row[4][site].sum9) + sum9_t'(wide_row[5][site].sum9) +
          sum9_t'(wide_row[6][site].sum9) + sum9_t'(wide_row[7][site].sum9) +
          sum9_t'(wide_row[8][site].sum9);
      shared_sum5[site] = sum5_t'(sum5_row[4][site]) + sum5_t'(sum5_row[5][site]) +
          sum5_t'(sum5_row[6][site]);

      shared_sat9[site] = 1'b0;
      for (int row = 2; row <= 8; row++) begin
        shared_sat9[site] |= wide_row[row][site].sat9;
      end
    end
  end

  // Stage 2: add the rows of each centre that no other centre reads
  sum9_site_t [Centres-1:0][CoreColumns-1:0] partial;
  sum9_site_t [Centres-1:0][CoreColumns-1:0] partial_q;

  for (genvar centre = 0; centre < Centres; centre++) begin : g_centre
    localparam int unsigned Centre = centre + JetRadius;
    localparam int unsigned WindowFirst = centre;
    localparam int unsigned WindowLast = centre + 2 * JetRadius;
    localparam int unsigned OwnSumFirst = (centre < Centres - 1) ? WindowFirst : WindowLast - 1;
    localparam int unsigned OwnSumSecond = (centre == 0) ? WindowFirst + 1 : WindowLast;
    localparam int unsigned Own5First = (centre < Centres - 1) ? Centre - 2 : Centre + 1;
    localparam int unsigned Own5Second = (centre == 0) ? Centre - 1 : Centre + 2;

    always_comb begin
      for (int site = 0; site < CoreColumns; site++) begin
        partial[centre][site].t_9x9 = shared_sum9[site] +
            sum9_t'(wide_row[OwnSumFirst][site].sum9) + sum9_t'(wide_row[OwnSumSecond][site].sum9);
        partial[centre][site].t_5x5 = shared_sum5[site] + sum5_t'(sum5_row[Own5First][site]) +
            sum5_t'(sum5_row[Own5Second][site]);
        partial[centre][site].t9_sat = shared_sat9[site] ||
            wide_row[OwnSumFirst][site].sat9 || wide_row[OwnSumSecond][site].sat9;
      end
    end
  end

  // Stage 3 passes the sums on
  always_ff @(posedge clk_i) begin
    partial_q <= partial;
    site_o <= partial_q;
  end

endmodule
