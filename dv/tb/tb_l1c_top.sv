// Cassis-L1CT top-level testbench

module tb_l1c_top;
  import l1c_tb_pkg::*;

  l1c_tb_if tb_if ();

  // Clock, 400 MHz
  initial tb_if.clk_i = 1'b0;
  always #1.25 tb_if.clk_i = ~tb_if.clk_i;

  `include "l1c_tb_dut.svh"

  // Cover points of the testbench's own checks at the ports
  jet_tie_won_across_phi_edge :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[0]);
  jet_tie_lost_across_phi_edge :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[1]);
  jet_tie_won_across_eta_edge :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[2]);
  jet_tie_lost_across_eta_edge :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[3]);
  jet_tie_inside_core :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[4]);
  jet_subtracted_to_zero :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[5]);
  resync_with_events_queued :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[6]);
  resync_inside_event :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[7]);
  resync_with_accept_in_word :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[8]);
  align_zero_just_after_lock_wait :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[9]);
  resync_frame_compared :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[10]);
  timebase_read_at_strobe :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[11]);
  switch_cancelled_while_idle :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[12]);
  resync_ended_after_drop :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[13]);
  accept_taken_at_resync_end :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[14]);
  orbit_length_taken_at_strobe :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[15]);
  orbit_length_after_take_edge :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[16]);
  realign_at_window_close :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[17]);
  lane_mask_taken_three_before_beat :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[18]);
  lane_mask_left_two_before_beat :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[19]);

  // Cover points of free-running records, a resync on a kept switch, a one-edge reset and reads
  // whose write data moves
  window_behind_free_count_record :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[20]);
  window_ahead_of_free_count_record :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[21]);
  resync_held_past_kept_switch :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[22]);
  one_edge_reset_on_bank_one :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[23]);
  read_wdata_changed_in_wait_state :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover[24]);

  // Cover points of the readout cases
  accept_window_older_than_ring :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_readout[0]);
  overwritten_window_sent_with_data :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_readout[1]);
  overwritten_window_sent_without_data :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_readout[2]);
  busy_held_by_old_window :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_readout[3]);
  busy_released_after_old_window :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_readout[4]);
  waiting_window_overwritten_without_data :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_readout[5]);
  waiting_window_overwritten_just_before_slot :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_readout[6]);
  waiting_window_overwritten_past_serial_wrap :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_readout[7]);
  copy_edge_before_overwrite :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_readout[8]);
  copy_edge_at_overwrite :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_readout[9]);

  // Cover points of the pending readout events
  window_kept_across_orbit_write :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_pending[0]);
  region_kept_across_region_write :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_pending[1]);
  busy_from_accept_strobe :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_pending[2]);
  waiting_window_sent_without_data :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_pending[3]);
  event_without_record_sent_without_data :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_pending[4]);
  busy_rise_at_younger_window :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_pending[5]);
  old_window_busy_span :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_pending[6]);
  old_window_busy_until_copy :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_pending[7]);
  accept_kept_at_drop_edge :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_pending[8]);
  accept_dropped_at_drop_edge :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_pending[9]);

  // Cover points of busy falling after each cause that held it alone
  busy_fall_after_resync :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_busy[0]);
  busy_fall_after_readout_enable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_busy[1]);
  busy_fall_after_phase_error :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_busy[2]);
  busy_fall_after_first_bc0 :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_busy[3]);

  // Cover points of the accepts next to a CONTROL.readout_enable write
  accept_three_before_readout_disable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[0]);
  accept_two_before_readout_disable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[1]);
  accept_one_before_readout_disable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[2]);
  accept_at_readout_disable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[3]);
  accept_one_after_readout_disable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[4]);
  accept_two_after_readout_disable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[5]);
  accept_three_after_readout_disable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[6]);
  accept_three_before_readout_enable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[7]);
  accept_two_before_readout_enable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[8]);
  accept_one_before_readout_enable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[9]);
  accept_at_readout_enable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[10]);
  accept_one_after_readout_enable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[11]);
  accept_two_after_readout_enable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[12]);
  accept_three_after_readout_enable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[13]);

  // Cover points of the accepts next to a CONTROL.resync write
  accept_three_before_control_resync :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[14]);
  accept_two_before_control_resync :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[15]);
  accept_one_before_control_resync :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[16]);
  accept_at_control_resync :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[17]);
  accept_one_after_control_resync :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[18]);
  accept_two_after_control_resync :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[19]);
  accept_three_after_control_resync :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[20]);

  // Cover points of the accepts next to a CONTROL.resync write that disables readout
  accept_three_before_control_resync_disable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[21]);
  accept_two_before_control_resync_disable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[22]);
  accept_one_before_control_resync_disable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[23]);
  accept_at_control_resync_disable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[24]);
  accept_one_after_control_resync_disable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[25]);
  accept_two_after_control_resync_disable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[26]);
  accept_three_after_control_resync_disable :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_enable[27]);

  // Cover points of the rate settings written next to a closing edge
  rate_setting_written_before_close :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_rates[0]);
  rate_setting_written_at_close :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_rates[1]);
  rate_setting_written_after_close :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_rates[2]);
  rate_setting_written_at_stray_close :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_rates[3]);

  // Cover points of the sweeps over the specified edges
  switch_cancelled_at_gap_start :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_edges[0]);
  switch_cancelled_at_gap_end :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_edges[1]);
  switch_kept_two_before_beat :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_edges[2]);
  switch_cancelled_before_last_old_beat :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_edges[3]);
  lock_wait_by_lock_zero16 :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_edges[4]);
  lock_wait_by_timeout_zero16 :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_edges[5]);
  lock_wait_by_timeout_write_zero16 :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_edges[6]);
  lock_wait_zero15_waits_an_orbit :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_edges[7]);
  timebase_read_swept :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_edges[8]);
  resync_beat_three_after_start_read :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_edges[9]);
  resync_beat_four_after_start_unaligned :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_edges[10]);
  status_aligned_read_at_its_edge :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_edges[11]);

  // Cover points of the timing lanes and out-of-time rejection
  timing_lanes_masked_at_reset :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[0]);
  timing_lanes_joined_on_resync :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[1]);
  timing_lanes_joined_behind_towers :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[2]);
  timing_lane_lost_unmasked :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[3]);
  timing_lane_lost_masked :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[4]);
  timing_crc_error_read_out :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[5]);
  saturated_flagged_none_rejected :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[6]);
  rejection_enabled_by_switch :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[7]);
  flagged_deposits_kept :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[8]);
  every_flagged_deposit_rejected :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[9]);
  part_of_flagged_deposits_rejected :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[10]);
  pileup_moved_by_rejection :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[11]);
  spy_timing_lane26_read_back :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[12]);
  rate_reject_result_read :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[13]);
  ecal_and_hcal_rejected :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[14]);
  timing_lane_lost_masked_at_full_spread :
  cover property (@(posedge tb_if.clk_i) tb_if.tb_cover_timing[15]);

  initial begin
    l1c_tb_cfg cfg;
    l1c_env env;
    bit passed;
    bit [31:0] check;

    // Check the testbench codes before using them
    check = l1c_crc::text("123456789");
    if (check != 32'hFC89_1918) begin
      $display("[tb] FAIL: testbench CRC-32 gives %08x for the check string", check);
      $fatal(1);
    end
    for (int c = 0; c < 16; c++) begin
      bit [3:0] cmd;
      int kind;
      int model_cmd;
      l1c_fc_code::decode(l1c_fc_code::encode(4'(c)) ^ 8'h20, cmd, kind);
      if (l1c_fc_code::encode(
              4'(c)
          ) != 8'(l1c_model_fc_encode(
              c
          )) || cmd != 4'(c) || kind != 1 || l1c_model_fc_decode(
              int'(l1c_fc_code::encode(4'(c))), model_cmd
          ) != 0 || model_cmd != c) begin
        $display("[tb] FAIL: fast-command code of %0d disagrees with the model", c);
        $fatal(1);
      end
    end

    cfg = new();
    cfg.load();
    env = new(tb_if, cfg);
    env.run();
    passed = env.report();
    if (!passed) $fatal(1);
    $finish;
  end
endmodule
