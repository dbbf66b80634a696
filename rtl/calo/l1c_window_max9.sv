// Window 9 x 9 maxima and row classes

module l1c_window_max9
  import l1c_pkg::*;
  import l1c_window_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input quadrant_t quadrant_i,
    input beat_t beat_i,
    input logic eta_side_i,
    input total_t [RowsPerGroup-1:0][CoreColumns-1:0] max9_i,
    input half_t [RowsPerGroup-1:0][CoreColumns-1:0] half_i,
    output logic [Centres-1:0] below_upper_o,
    output logic [Centres-1:0] above_upper_o,
    output class_max_t [Centres-1:0][CoreColumns-1:0] site_o
);

  localparam int unsigned NewestRow = BufferRows - RowsPerGroup;

  // Reject a window shape the row sets below were not drawn for
  if (JetRadius != 4 || RowsPerGroup != 3 || BufferRows != 8) begin : g_shape
    $error("l1c_window_max9: row sets need a nine-row window and three centre rows");
  end

  // Region of the window rows
  quadrant_t quadrant_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quadrant_q <= '0;
    end else begin
      quadrant_q <= quadrant_i;
    end
  end

  // Row classes for the group leaving the row stages
  logic [Centres-1:0][WindowRows-1:0] row_upper;
  logic [Centres-1:0][WindowRows-1:0] row_upper_q;

  always_comb begin
    int first_row;
    first_row = RowsPerGroup * int'(beat_i) - int'(RowsPerGroup) - int'(BufferRows);
    for (int centre = 0; centre < Centres; centre++) begin
      for (int row = 0; row < WindowRows; row++) begin
        row_upper[centre][row] = phi_key(first_row + row, quadrant_q) >
            phi_key(first_row + centre + int'(JetRadius), quadrant_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row_upper_q <= row_upper;
  end

  // Line buffer by window row
  // Rows 0 and 1 are read only through the runs kept from earlier beats, so they are not held.
  total_t [BufferRows-1:Row5First][CoreColumns-1:0] held_max9_q;
  half_t [BufferRows-1:CentreRowFirst][CoreColumns-1:0] held_half_q;

  always_ff @(posedge clk_i) begin
    // Move the held rows up by one group
    for (int row = Row5First; row + RowsPerGroup < BufferRows; row++) begin
      held_max9_q[row] <= held_max9_q[row+RowsPerGroup];
    end
    for (int row = CentreRowFirst; row + RowsPerGroup < BufferRows; row++) begin
      held_half_q[row] <= held_half_q[row+RowsPerGroup];
    end

    // Load the arriving group as the newest rows
    for (int row = 0; row < RowsPerGroup; row++) begin
      held_max9_q[NewestRow+row] <= max9_i[row];
      held_half_q[NewestRow+row] <= half_i[row];
    end
  end

  // Window rows, the held rows followed by the arriving group
  // Row 4 is read only through the run of rows 3 and 4 kept from an earlier beat.
  /* verilator lint_off UNUSEDSIGNAL */
  total_t [WindowRows-1:Row5First][CoreColumns-1:0] max9_row;
  /* verilator lint_on UNUSEDSIGNAL */

  assign max9_row = {max9_i, held_max9_q};

  // Stage 2: row maxima by runs of rows that share a class
  // A run over rows 0 to 5 is the run over rows 6 to 10 of one or two beats before, so only the
  // newest runs are compared and the rest are kept.
  total_t [CoreColumns-1:0] rows_6_8;
  total_t [CoreColumns-1:0] rows_7_8;
  total_t [CoreColumns-1:0] rows_9_10;
  total_t [1:0][CoreColumns-1:0] rows_6_8_q;
  total_t [1:0][CoreColumns-1:0] rows_7_8_q;
  total_t [1:0][CoreColumns-1:0] rows_9_10_q;
  run_max_t [CoreColumns-1:0] run_max;

  always_comb begin
    for (int site = 0; site < CoreColumns; site++) begin
      rows_7_8[site]  = max_total(max9_row[7][site], max9_row[8][site]);
      rows_6_8[site]  = max_total(max9_row[6][site], rows_7_8[site]);
      rows_9_10[site] = max_total(max9_row[9][site], max9_row[10][site]);
    end
  end

  always_ff @(posedge clk_i) begin
    rows_6_8_q  <= {rows_6_8_q[0], rows_6_8};
    rows_7_8_q  <= {rows_7_8_q[0], rows_7_8};
    rows_9_10_q <= {rows_9_10_q[0], rows_9_10};
  end

  always_comb begin
    for (int site = 0; site < CoreColumns; site++) begin
      run_max[site].rows_0_2  = rows_6_8_q[1][site];
      run_max[site].rows_1_2  = rows_7_8_q[1][site];
      run_max[site].rows_3_4  = rows_9_10_q[1][site];
      run_max[site].rows_3_5  = rows_6_8_q[0][site];
      run_max[site].rows_6_8  = rows_6_8[site];
      run_max[site].rows_7_8  = rows_7_8[site];
      run_max[site].rows_9_10 = rows_9_10[site];
    end
  end

  // Stage 2: class the row maxima of each centre's 9 x 9 windows
  // Only the row runs that the quadrant seam can reach take their class from the row masks. The
  // other rows keep their class on every beat. A window holds one seam at most, so the classes of
  // the moving runs come in a few patterns only, and each pattern takes one shared maximum.
  class_max_t [Centres-1:0][CoreColumns-1:0] partial;
  class_max_t [Centres-1:0][CoreColumns-1:0] partial_q;

  for (genvar centre = 0; centre < Centres; centre++) begin : g_centre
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
        half_strict = eta_side_i ? held_half_q[CentreRowFirst+centre][site].high :
            held_half_q[CentreRowFirst+centre][site].low;
        half_loose = eta_side_i ? held_half_q[CentreRowFirst+centre][site].low :
            held_half_q[CentreRowFirst+centre][site].high;
        pair_max = '0;
        other_max = '0;
        all_max = '0;

        case (centre)
          0: begin
            fixed.strict = max_total(max9_row[5][site], half_strict);
            fixed.loose = max_total(max9_row[3][site], half_loose);
            pair_max = max_total(run_max[site].rows_0_2, run_max[site].rows_6_8);
            moving.strict = row_upper_q[centre][0] ? pair_max :
                row_upper_q[centre][6] ? run_max[site].rows_6_8 : '0;
            moving.loose = !row_upper_q[centre][6] ? pair_max :
                !row_upper_q[centre][0] ? run_max[site].rows_0_2 : '0;
          end
          1: begin
            fixed.strict = half_strict;
            fixed.loose = max_total(run_max[site].rows_3_4, half_loose);
            pair_max = max_total(run_max[site].rows_6_8, max9_row[9][site]);
            other_max = max_total(run_max[site].rows_1_2, max9_row[9][site]);
            all_max = max_total(run_max[site].rows_1_2, pair_max);
            moving.strict = row_upper_q[centre][1] ? all_max :
                row_upper_q[centre][9] ? pair_max :
                row_upper_q[centre][6] ? run_max[site].rows_6_8 : '0;
            moving.loose = !row_upper_q[centre][6] ? all_max :
                !row_upper_q[centre][9] ? other_max :
                !row_upper_q[centre][1] ? run_max[site].rows_1_2 : '0;
          end
          default: begin
            fixed.strict = max_total(run_max[site].rows_7_8, half_strict);
            fixed.loose = half_loose;
            pair_max = max_total(max9_row[2][site], run_max[site].rows_3_5);
            other_max = max_total(max9_row[2][site], run_max[site].rows_9_10);
            all_max = max_total(pair_max, run_max[site].rows_9_10);
            moving.strict = row_upper_q[centre][3] ? all_max :
                row_upper_q[centre][2] ? other_max :
                row_upper_q[centre][9] ? run_max[site].rows_9_10 : '0;
            moving.loose = !row_upper_q[centre][9] ? all_max :
                !row_upper_q[centre][2] ? pair_max :
                !row_upper_q[centre][3] ? run_max[site].rows_3_5 : '0;
          end
        endcase

        partial[centre][site].strict = max_total(fixed.strict, moving.strict);
        partial[centre][site].loose  = max_total(fixed.loose, moving.loose);
      end
    end
  end

  // Keep the classes of the 3 x 3 neighbour rows for stage 3
  logic [Centres-1:0] below_upper_q;
  logic [Centres-1:0] above_upper_q;

  always_ff @(posedge clk_i) begin
    partial_q <= partial;
    site_o <= partial_q;
    for (int centre = 0; centre < Centres; centre++) begin
      below_upper_q[centre] <= row_upper_q[centre][CentreRowFirst+centre-1];
      above_upper_q[centre] <= row_upper_q[centre][CentreRowFirst+centre+1];
    end
  end

  assign below_upper_o = below_upper_q;
  assign above_upper_o = above_upper_q;

endmodule
