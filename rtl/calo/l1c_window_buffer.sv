// Window line buffer

module l1c_window_buffer
  import l1c_pkg::*;
  import l1c_window_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] quadrant_i,
    input beat_t beat_i,
    input row_done_t [RowsPerGroup-1:0][CoreColumns-1:0] wide_i,
    input row5_sum_t [RowsPerGroup-1:0][CoreColumns-1:0] sum5_i,
    input column_t [RowsPerGroup-1:0][Columns-1:EdgeColumn] tower_i,
    input half_t [RowsPerGroup-1:0][CoreColumns-1:0] half_i,
    input row3_t [RowsPerGroup-1:0][CoreColumns-1:0] row3_i,
    output row_done_t [BufferRows-1:0][CoreColumns-1:0] wide_o,
    output row5_sum_t [BufferRows-1:Row5First][CoreColumns-1:0] sum5_o,
    output column_t [BufferRows-1:CentreLateFirst][Columns-1:EdgeColumn] tower_o,
    output half_t [BufferRows-1:CentreRowFirst][CoreColumns-1:0] half_o,
    output row3_t [BufferRows-1:Row3LateFirst][CoreColumns-1:0] row3_o,
    output logic run_valid_o,
    output logic [RowsPerGroup-1:0][WindowRows-1:0] row_upper_o
);

  localparam int unsigned NewestRow = BufferRows - RowsPerGroup;

  // Region of the window rows
  logic [1:0] quadrant_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quadrant_q <= '0;
    end else begin
      quadrant_q <= quadrant_i;
    end
  end

  // Window row masks for the group leaving the row stages
  logic [Row5First-1:0] row_valid;
  logic [RowsPerGroup-1:0][WindowRows-1:0] row_upper;
  logic [Row5First-1:0] row_valid_q;
  logic run_valid;
  logic run_valid_q;
  logic [RowsPerGroup-1:0][WindowRows-1:0] row_upper_q;

  always_comb begin
    int first_row;
    first_row = RowsPerGroup * int'(beat_i) - int'(RowsPerGroup) - int'(BufferRows);
    for (int row = 0; row < Row5First; row++) begin
      row_valid[row] = first_row + row >= 0 && first_row + row < int'(Rows);
    end
    run_valid = first_row + 2 >= 0;
    for (int centre = 0; centre < RowsPerGroup; centre++) begin
      for (int row = 0; row < WindowRows; row++) begin
        row_upper[centre][row] = phi_key(first_row + row, quadrant_q) >
            phi_key(first_row + centre + int'(JetRadius), quadrant_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row_valid_q <= row_valid;
    run_valid_q <= run_valid;
    row_upper_q <= row_upper;
  end

  assign run_valid_o = run_valid_q;
  assign row_upper_o = row_upper_q;

  // Line buffer by window row
  // A field is held only from the first row that a window reads it. The 3 x 3 rows are held one
  // group longer, because stage 3 reads their maxima and the centre towers one cycle later.
  row_done_t [BufferRows-1:0][CoreColumns-1:0] wide_q;
  row5_sum_t [BufferRows-1:Row5First][CoreColumns-1:0] sum5_q;
  column_t [BufferRows-1:CentreLateFirst][Columns-1:EdgeColumn] tower_q;
  half_t [BufferRows-1:CentreRowFirst][CoreColumns-1:0] half_q;
  row3_t [BufferRows-1:Row3LateFirst][CoreColumns-1:0] row3_q;

  always_ff @(posedge clk_i) begin
    // Move the held rows up by one group
    for (int row = 0; row + RowsPerGroup < BufferRows; row++) begin
      wide_q[row] <= wide_q[row+RowsPerGroup];
    end
    for (int row = Row5First; row + RowsPerGroup < BufferRows; row++) begin
      sum5_q[row] <= sum5_q[row+RowsPerGroup];
    end
    for (int row = CentreLateFirst; row + RowsPerGroup < BufferRows; row++) begin
      tower_q[row] <= tower_q[row+RowsPerGroup];
    end
    for (int row = Row3LateFirst; row + RowsPerGroup < BufferRows; row++) begin
      row3_q[row] <= row3_q[row+RowsPerGroup];
    end
    for (int row = CentreRowFirst; row + RowsPerGroup < BufferRows; row++) begin
      half_q[row] <= half_q[row+RowsPerGroup];
    end

    // Load the arriving group as the newest rows
    for (int row = 0; row < RowsPerGroup; row++) begin
      wide_q[NewestRow+row]  <= wide_i[row];
      sum5_q[NewestRow+row]  <= sum5_i[row];
      tower_q[NewestRow+row] <= tower_i[row];
      half_q[NewestRow+row]  <= half_i[row];
      row3_q[NewestRow+row]  <= row3_i[row];
    end
  end

  // Held rows
  // Rows outside the crossing arrive cleared. Only window rows 0 and 1 can still hold a row from
  // before the crossing's first beat when a site of the crossing reads them, so they alone keep
  // the row mask.
  always_comb begin
    for (int row = 0; row < BufferRows; row++) begin
      if (row < Row5First) begin
        wide_o[row] = row_valid_q[row] ? wide_q[row] : '0;
      end else begin
        wide_o[row] = wide_q[row];
      end
    end
  end

  assign sum5_o  = sum5_q;
  assign tower_o = tower_q;
  assign half_o  = half_q;
  assign row3_o  = row3_q;

endmodule
