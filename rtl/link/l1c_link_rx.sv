// Input link receiver

module l1c_link_rx
  import l1c_pkg::*;
  import l1c_link_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [InputLanes-1:0]                    rx_valid_i,
    input logic [InputLanes-1:0]                    rx_ctrl_i,
    input logic [InputLanes-1:0][LaneWordWidth-1:0] rx_data_i,

           l1c_cfg_if.unit                              cfg,
    output logic                     [CfgDataWidth-1:0] cfg_rdata_o,
           l1c_raw_if.source                            raw,
           l1c_link_status_if.source                    status,
           l1c_spy_if.source                            spy
);

  // Register the lane ports
  logic   [InputLanes-1:0]                    word_valid_q;
  logic   [InputLanes-1:0]                    word_ctrl_q;
  logic   [InputLanes-1:0][LaneWordWidth-1:0] word_data_q;
  stamp_t                                     stamp_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_valid_q <= '0;
      word_ctrl_q  <= '0;
      stamp_q      <= '0;
    end else begin
      word_valid_q <= rx_valid_i;
      word_ctrl_q  <= rx_ctrl_i;
      stamp_q      <= stamp_q + 1'b1;
    end
  end

  // Zero a word not received, so the elastic buffers are written straight from these flops
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < InputLanes; lane++) begin
      word_data_q[lane] <= rx_valid_i[lane] ? rx_data_i[lane] : '0;
    end
  end

  // Settings from the register block
  logic         [InputLanes-1:0]                    mask;
  lock_count_t                                      verify;
  lock_count_t                                      loss;
  timeout_t                                         timeout;

  // Receive every lane
  logic         [InputLanes-1:0]                    locked;
  logic         [InputLanes-1:0]                    locked_next;
  logic         [InputLanes-1:0]                    zero_header;
  logic         [InputLanes-1:0]                    header_error;
  logic         [InputLanes-1:0]                    lock_loss;
  logic         [InputLanes-1:0][LaneWordWidth-1:0] lane_word;
  logic         [InputLanes-1:0][LaneWordWidth-1:0] header_word;
  lane_status_t [InputLanes-1:0]                    lane_status;
  logic         [InputLanes-1:0]                    late;
  logic         [InputLanes-1:0]                    crc_error;
  logic         [InputLanes-1:0]                    stale;
  // Read points are watched only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [InputLanes-1:0]                    read_en;
  stamp_t       [InputLanes-1:0]                    read_stamp;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                             lookup;
  crossing_t                                        lookup_crossing;
  crossing_t                                        start_crossing;
  logic                                             lookup_start;
  logic                                             lookup_aligned;
  logic                                             read;
  beat_t                                            read_beat;
  logic                                             close;
  logic                                             align_done;

  for (genvar lane = 0; lane < InputLanes; lane++) begin : g_lane
    l1c_lane_rx #(
        .LaneId(lane)
    ) u_lane_rx (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .word_valid_i     (word_valid_q[lane]),
        .word_ctrl_i      (word_ctrl_q[lane]),
        .word_data_i      (word_data_q[lane]),
        .stamp_i          (stamp_q),
        .verify_i         (verify),
        .loss_i           (loss),
        .orbit_length_i   (cfg.orbit_length),
        .locked_o         (locked[lane]),
        .locked_next_o    (locked_next[lane]),
        .zero_header_o    (zero_header[lane]),
        .header_error_o   (header_error[lane]),
        .lock_loss_o      (lock_loss[lane]),
        .lookup_i         (lookup),
        .lookup_crossing_i(lookup_crossing),
        .start_crossing_i (start_crossing),
        .lookup_start_i   (lookup_start),
        .lookup_aligned_i (lookup_aligned),
        .masked_i         (mask[lane]),
        .read_i           (read),
        .read_beat_i      (read_beat),
        .word_o           (lane_word[lane]),
        .header_word_o    (header_word[lane]),
        .close_i          (close),
        .align_done_i     (align_done),
        .status_o         (lane_status[lane]),
        .late_o           (late[lane]),
        .crc_error_o      (crc_error[lane]),
        .stale_o          (stale[lane]),
        .read_en_o        (read_en[lane]),
        .read_stamp_o     (read_stamp[lane])
    );
  end

  // Align the lanes and run the read timebase. Alignment takes each lane's lock together with
  // the header that sets it, at the edge it sees that header's crossing-zero flag.
  tag_t                  read_tag;
  logic                  read_flip;
  // The status takes only crossing, serial, aligned and bank of the closed tag
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t                  closed_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  closed_any;
  logic                  realign_needed;
  logic [InputLanes-1:0] lane_aligned;
  logic [InputLanes-1:0] out_of_alignment;

  l1c_deskew u_deskew (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .zero_header_i     (zero_header),
      .locked_i          (locked_next),
      .mask_i            (mask),
      .stale_i           (stale),
      .timeout_i         (timeout),
      .realign_i         (cfg.realign),
      .switch_request_i  (cfg.switch_request),
      .orbit_length_i    (cfg.orbit_length),
      .lookup_o          (lookup),
      .lookup_crossing_o (lookup_crossing),
      .start_crossing_o  (start_crossing),
      .lookup_start_o    (lookup_start),
      .lookup_aligned_o  (lookup_aligned),
      .read_o            (read),
      .read_beat_o       (read_beat),
      .tag_o             (read_tag),
      .flip_o            (read_flip),
      .close_o           (close),
      .closed_tag_o      (closed_tag),
      .closed_any_o      (closed_any),
      .align_done_o      (align_done),
      .realign_needed_o  (realign_needed),
      .lane_aligned_o    (lane_aligned),
      .out_of_alignment_o(out_of_alignment)
  );

  // Answer the configuration bus
  l1c_link_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (cfg.valid),
      .req_write_i       (cfg.write),
      .req_addr_i        (cfg.addr),
      .req_wdata_i       (cfg.wdata),
      .rdata_o           (cfg_rdata_o),
      .header_error_i    (header_error),
      .lock_loss_i       (lock_loss),
      .late_i            (late),
      .crc_error_i       (crc_error),
      .locked_i          (locked),
      .lane_aligned_i    (lane_aligned),
      .out_of_alignment_i(out_of_alignment),
      .mask_o            (mask),
      .verify_o          (verify),
      .loss_o            (loss),
      .timeout_o         (timeout)
  );

  // Place lane words on the tower grid
  raw_tower_t    [RowsPerGroup-1:0][Columns-1:0] tower;
  tower_timing_t [RowsPerGroup-1:0][Columns-1:0] out_of_time;

  always_comb begin
    for (int unsigned lane = 0; lane < TowerLanes; lane++) begin
      for (int unsigned index = 0; index < TowersPerWord; index++) begin
        tower[lane/LanesPerRow][TowersPerWord*(lane%LanesPerRow)+index] =
            lane_word[lane][$bits(raw_tower_t)*index+:$bits(raw_tower_t)];
      end
    end
  end

  // Place timing lane bits beside them, one row per lane
  always_comb begin
    for (int unsigned row = 0; row < TimingLanes; row++) begin
      for (int unsigned column = 0; column < Columns; column++) begin
        out_of_time[row][column] =
            lane_word[TowerLanes+row][$bits(tower_timing_t)*column+:$bits(tower_timing_t)];
      end
    end
  end

  // Drive the raw beat
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      raw.tag <= '0;
    end else begin
      raw.tag <= read_tag;
    end
  end

  always_ff @(posedge clk_i) begin
    raw.tower       <= tower;
    raw.out_of_time <= out_of_time;
  end

  // Send the link status of the closed crossing with the next header beat
  logic header_beat;

  assign header_beat = read_tag.valid && read_tag.beat == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      status.valid          <= 1'b0;
      status.serial         <= '0;
      status.crossing       <= '0;
      status.lane           <= '0;
      status.aligned        <= 1'b0;
      status.realign_needed <= 1'b0;
      status.bank           <= 1'b0;
      status.bank_flip      <= 1'b0;
    end else begin
      status.valid     <= header_beat && closed_any;
      status.bank_flip <= header_beat && read_flip;
      if (header_beat && closed_any) begin
        status.serial         <= closed_tag.serial;
        status.crossing       <= closed_tag.crossing;
        status.lane           <= lane_status;
        status.aligned        <= closed_tag.aligned;
        status.realign_needed <= realign_needed;
        status.bank           <= closed_tag.bank;
      end
    end
  end

  // Send the alignment strobe without delay. The control unit tells an alignment that completes
  // after a realignment from the one before it by the edge of this strobe.
  assign status.align_done = align_done;

  // Show the spy buffer every word read, the header word on the header beat
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      spy.tag <= '0;
    end else begin
      spy.tag <= read_tag;
    end
  end

  always_ff @(posedge clk_i) begin
    spy.word <= header_beat ? header_word : lane_word;
  end

endmodule
