// Window centre towers and 3 x 3 maxima

module l1c_window_max3
  import l1c_pkg::*;
  import l1c_window_pkg::*;
(
    input logic clk_i,
    input row3_max_t [RowsPerGroup-1:0][CoreColumns-1:0] row3_i,
    input total_t [RowsPerGroup-1:0][Columns-1:EdgeColumn] total_i,
    input cal_t [Centres-1:0][Columns-1:EdgeColumn] centre_ecal_i,
    input logic [Centres-1:0] below_upper_i,
    input logic [Centres-1:0] above_upper_i,
    input logic eta_side_i,
    output max3_site_t [Centres-1:0][CoreColumns-1:0] site_o
);

  localparam int unsigned NewestRow = BufferRows - RowsPerGroup;

  function automatic cal_t keep_cal(cal_t value, logic keep);
    return keep ? value : '0;
  endfunction

  // Line buffer by window row
  // Stage 3 reads the 3 x 3 maxima and the centre towers one group after stage 2, so that the
  // maxima need no stage register.
  row3_max_t [BufferRows-1:Row3LateFirst][CoreColumns-1:0] held_row3_q;
  total_t [BufferRows-1:CentreLateFirst][Columns-1:EdgeColumn] held_total_q;

  always_ff @(posedge clk_i) begin
    // Move the held rows up by one group
    for (int row = Row3LateFirst; row + RowsPerGroup < BufferRows; row++) begin
      held_row3_q[row] <= held_row3_q[row+RowsPerGroup];
    end
    for (int row = CentreLateFirst; row + RowsPerGroup < BufferRows; row++) begin
      held_total_q[row] <= held_total_q[row+RowsPerGroup];
    end

    // Load the arriving group as the newest rows
    for (int row = 0; row < RowsPerGroup; row++) begin
      held_row3_q[NewestRow+row]  <= row3_i[row];
      held_total_q[NewestRow+row] <= total_i[row];
    end
  end

  // Stage 3: class the 3 x 3 neighbours of each centre
  // Only the row that the quadrant seam can reach takes its class from the row mask.
  for (genvar centre = 0; centre < Centres; centre++) begin : g_centre
    localparam int unsigned CentreLate = CentreLateFirst + centre;

    logic below_upper;
    logic above_upper;

    assign below_upper = below_upper_i[centre];
    assign above_upper = above_upper_i[centre];

    // Centre row towers, zero past column 31
    total_t [Columns:EdgeColumn] centre_total;
    cal_t   [Columns:EdgeColumn] centre_ecal;

    assign centre_total = {total_t'('0), held_total_q[CentreLate]};
    assign centre_ecal  = {cal_t'('0), centre_ecal_i[centre]};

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
        t_strict = eta_side_i ? centre_total[column+1] : centre_total[column-1];
        t_loose  = eta_side_i ? centre_total[column-1] : centre_total[column+1];
        e_strict = eta_side_i ? centre_ecal[column+1] : centre_ecal[column-1];
        e_loose  = eta_side_i ? centre_ecal[column-1] : centre_ecal[column+1];
        t_below  = held_row3_q[CentreLate-1][site].t_max;
        t_above  = held_row3_q[CentreLate+1][site].t_max;
        e_below  = held_row3_q[CentreLate-1][site].e_max;
        e_above  = held_row3_q[CentreLate+1][site].e_max;

        case (centre)
          0: begin
            t3_strict[site] = max_total(t_above, t_strict);
            t3_loose[site]  = max_total(t_below, t_loose);
            e3_strict[site] = max_cal(e_above, e_strict);
            e3_loose[site]  = max_cal(e_below, e_loose);
          end
          1: begin
            t3_strict[site] = max_total(t_strict, above_upper ? t_above : '0);
            t3_loose[site]  = max_total(max_total(t_below, t_loose), above_upper ? '0 : t_above);
            e3_strict[site] = max_cal(e_strict, keep_cal(e_above, above_upper));
            e3_loose[site]  = max_cal(max_cal(e_below, e_loose), keep_cal(e_above, !above_upper));
          end
          default: begin
            t3_strict[site] = max_total(max_total(t_above, t_strict), below_upper ? t_below : '0);
            t3_loose[site]  = max_total(t_loose, below_upper ? '0 : t_below);
            e3_strict[site] = max_cal(max_cal(e_above, e_strict), keep_cal(e_below, below_upper));
            e3_loose[site]  = max_cal(e_loose, keep_cal(e_below, !below_upper));
          end
        endcase
      end
    end

    always_ff @(posedge clk_i) begin
      for (int site = 0; site < CoreColumns; site++) begin
        site_o[centre][site].t_centre <= centre_total[site+int'(CoreColumnFirst)];
        site_o[centre][site].t3_max_strict <= t3_strict[site];
        site_o[centre][site].t3_max_loose <= t3_loose[site];
        site_o[centre][site].e3_max_strict <= e3_strict[site];
        site_o[centre][site].e3_max_loose <= e3_loose[site];
      end
    end
  end

endmodule
