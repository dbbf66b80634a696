// Window engine checker

module l1c_window_checker
  import l1c_pkg::*;
  import l1c_window_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic [RowsPerGroup-1:0][   WindowRows-1:0] row_upper_i,
    input tag_t                                       tower_tag_i,
    input tag_t                                       site_tag_i,
    input logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t_centre_i,
    input logic [SitesPerBeat-1:0][     CalWidth-1:0] e_centre_i,
    input logic [SitesPerBeat-1:0][    Sum3Width-1:0] t_3x3_i,
    input logic [SitesPerBeat-1:0][    Sum5Width-1:0] t_5x5_i,
    input logic [SitesPerBeat-1:0][    Sum9Width-1:0] t_9x9_i,
    input logic [SitesPerBeat-1:0][   Ecal3Width-1:0] e_3x3_i,
    input logic [SitesPerBeat-1:0][   Hcal3Width-1:0] h_3x3_i,
    input logic [SitesPerBeat-1:0][   StripWidth-1:0] e_strip_i,
    input logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t9_max_strict_i,
    input logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t9_max_loose_i,
    input logic [SitesPerBeat-1:0][     CalWidth-1:0] e3_max_strict_i,
    input logic [SitesPerBeat-1:0][     CalWidth-1:0] e3_max_loose_i,
    input logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t3_max_strict_i,
    input logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t3_max_loose_i,
    input logic [SitesPerBeat-1:0]                    t9_sat_i,
    input logic [SitesPerBeat-1:0]                    t3_sat_i,
    input logic [SitesPerBeat-1:0]                    e3_sat_i
);

  localparam int unsigned Latency = 4;

  // Count cycles out of reset
  logic [2:0] warm_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      warm_q <= '0;
    end else if (warm_q != 3'(Latency)) begin
      warm_q <= warm_q + 3'd1;
    end
  end

  tag_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      warm_q == 3'(Latency) |-> site_tag_i == $past(
      tower_tag_i, Latency
  ));

  // Nested windows of a core site
  logic [SitesPerBeat-1:0] core_site;
  logic [SitesPerBeat-1:0] bad_sum_order;
  logic [SitesPerBeat-1:0] bad_split;
  logic [SitesPerBeat-1:0] bad_ecal_order;
  logic [SitesPerBeat-1:0] bad_max_order;
  logic [SitesPerBeat-1:0] bad_ecal_max;
  logic [SitesPerBeat-1:0] bad_flags;

  always_comb begin
    for (int site = 0; site < int'(SitesPerBeat); site++) begin
      int row;
      row = int'(RowsPerGroup) * (int'(site_tag_i.beat) - 1) - 4 + site / int'(CoreColumns);
      core_site[site] = site_tag_i.valid && row >= int'(CoreRowFirst) && row <= int'(CoreRowLast);
      bad_sum_order[site] = core_site[site] && (
          Sum9Width'(t_5x5_i[site]) > t_9x9_i[site] ||
          Sum5Width'(t_3x3_i[site]) > t_5x5_i[site] ||
          Sum3Width'(t_centre_i[site]) > t_3x3_i[site]);
      bad_split[site] = core_site[site] &&
          Sum3Width'(e_3x3_i[site]) + Sum3Width'(h_3x3_i[site]) != t_3x3_i[site];
      bad_ecal_order[site] = core_site[site] && (
          Ecal3Width'(e_strip_i[site]) > e_3x3_i[site] ||
          StripWidth'(e_centre_i[site]) > e_strip_i[site]);
      bad_max_order[site] = core_site[site] && (
          t3_max_strict_i[site] > t9_max_strict_i[site] ||
          t3_max_loose_i[site] > t9_max_loose_i[site]);
      bad_ecal_max[site] = core_site[site] && (
          TowerSumWidth'(e_centre_i[site]) > t_centre_i[site] ||
          TowerSumWidth'(e3_max_strict_i[site]) > t3_max_strict_i[site] ||
          TowerSumWidth'(e3_max_loose_i[site]) > t3_max_loose_i[site]);
      bad_flags[site] = core_site[site] && (
          (t3_sat_i[site] && !t9_sat_i[site]) || (e3_sat_i[site] && !t3_sat_i[site]));
    end
  end

  sums_nested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_sum_order == '0);

  sum_split_ecal_hcal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_split == '0);

  ecal_sums_nested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_ecal_order == '0);

  maxima_nested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_max_order == '0);

  ecal_within_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_ecal_max == '0);

  saturation_nested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_flags == '0);

  // Row runs change class together, and the rows outside them never change class
  logic [Centres-1:0] run_mixed;
  logic [Centres-1:0] fixed_moved;

  always_comb begin
    run_mixed[0] = row_upper_i[0][1] != row_upper_i[0][0] ||
        row_upper_i[0][2] != row_upper_i[0][0] || row_upper_i[0][7] != row_upper_i[0][6] ||
        row_upper_i[0][8] != row_upper_i[0][6];
    run_mixed[1] = row_upper_i[1][2] != row_upper_i[1][1] ||
        row_upper_i[1][7] != row_upper_i[1][6] || row_upper_i[1][8] != row_upper_i[1][6];
    run_mixed[2] = row_upper_i[2][4] != row_upper_i[2][3] ||
        row_upper_i[2][5] != row_upper_i[2][3] || row_upper_i[2][10] != row_upper_i[2][9];
    fixed_moved[0] = row_upper_i[0][3] || !row_upper_i[0][5];
    fixed_moved[1] = row_upper_i[1][3] || row_upper_i[1][4];
    fixed_moved[2] = !row_upper_i[2][7] || !row_upper_i[2][8];
  end

  row_runs_share_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_mixed == '0);

  fixed_rows_keep_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fixed_moved == '0);

  // Moving runs take only the class patterns of one seam or none
  logic [Centres-1:0] odd_pattern;

  always_comb begin
    odd_pattern[0] = row_upper_i[0][0] && !row_upper_i[0][6];
    odd_pattern[1] = (row_upper_i[1][1] && !row_upper_i[1][9]) ||
        (row_upper_i[1][9] && !row_upper_i[1][6]);
    odd_pattern[2] = (row_upper_i[2][3] && !(row_upper_i[2][2] && row_upper_i[2][9])) ||
        (row_upper_i[2][2] && !row_upper_i[2][9]);
  end

  moving_runs_one_seam :
  assert property (@(posedge clk_i) disable iff (!rst_ni) odd_pattern == '0);

endmodule

bind l1c_window l1c_window_checker u_window_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .row_upper_i    (u_max9.row_upper_q),
    .tower_tag_i    (tower.tag),
    .site_tag_i     (site.tag),
    .t_centre_i     (site.t_centre),
    .e_centre_i     (site.e_centre),
    .t_3x3_i        (site.t_3x3),
    .t_5x5_i        (site.t_5x5),
    .t_9x9_i        (site.t_9x9),
    .e_3x3_i        (site.e_3x3),
    .h_3x3_i        (site.h_3x3),
    .e_strip_i      (site.e_strip),
    .t9_max_strict_i(site.t9_max_strict),
    .t9_max_loose_i (site.t9_max_loose),
    .e3_max_strict_i(site.e3_max_strict),
    .e3_max_loose_i (site.e3_max_loose),
    .t3_max_strict_i(site.t3_max_strict),
    .t3_max_loose_i (site.t3_max_loose),
    .t9_sat_i       (site.t9_sat),
    .t3_sat_i       (site.t3_sat),
    .e3_sat_i       (site.e3_sat)
);
