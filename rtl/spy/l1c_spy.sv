// Input spy buffer

module l1c_spy
  import l1c_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
           l1c_cfg_if.unit                    cfg,
    output logic           [CfgDataWidth-1:0] cfg_rdata_o,
           l1c_spy_if.spy                     spy,
    output logic                              busy_o
);

  localparam int unsigned RowWidth = $clog2(SpyRows);
  localparam int unsigned IndexWidth = $clog2(SpyCrossings);
  localparam int unsigned LaneIndexWidth = $clog2(InputLanes);
  localparam int unsigned HalfWidth = LaneWordWidth / 2;
  localparam int unsigned BeatRowWidth = InputLanes * LaneWordWidth;
  localparam beat_t LastBeat = beat_t'(BeatsPerCrossing - 1);
  localparam logic [LaneIndexWidth-1:0] LastLane = LaneIndexWidth'(InputLanes - 1);

  // Register fields
  localparam int unsigned ControlArm = 0;
  localparam int unsigned ControlAtCrossing = 1;
  localparam int unsigned StatusArmed = 0;
  localparam int unsigned StatusCapturing = 1;
  localparam int unsigned StatusFrozen = 2;
  localparam int unsigned StatusFirstLsb = 16;

  // SPY_ADDR, one 32-bit half of one stored word
  typedef struct packed {
    logic [IndexWidth-1:0]     crossing;
    beat_t                     beat;
    logic [LaneIndexWidth-1:0] lane;
    logic                      upper;
  } position_t;

  localparam int unsigned PositionWidth = $bits(position_t);

  typedef enum logic [1:0] {
    SpyIdle      = 2'd0,
    SpyArmed     = 2'd1,
    SpyCapturing = 2'd2,
    SpyFrozen    = 2'd3
  } spy_state_e;

  // Step to the next half word, lane, beat and crossing
  function automatic position_t step_position(position_t position);
    position_t next;
    next = position;
    next.upper = !position.upper;
    if (position.upper) begin
      if (position.lane != LastLane) begin
        next.lane = position.lane + 1'b1;
      end else begin
        next.lane = '0;
        if (position.beat != LastBeat) begin
          next.beat = position.beat + 1'b1;
        end else begin
          next.beat = '0;
          next.crossing = position.crossing + 1'b1;
        end
      end
    end
    return next;
  endfunction

  // Byte lanes, bank and block settings do not reach the spy buffer
  logic unused_inputs;
  assign unused_inputs = ^{cfg.addr[1:0], cfg.wdata[CfgDataWidth-1:PositionWidth], cfg.bank,
                           cfg.quadrant, cfg.eta_side, cfg.orbit_length, cfg.realign,
                           cfg.switch_request, spy.tag.serial, spy.tag.bank, spy.tag.first,
                           spy.tag.aligned};

  spy_state_e                                         state_q;
  logic                                               at_crossing_q;
  crossing_t                                          start_q;
  crossing_t                                          first_q;
  logic       [    IndexWidth-1:0]                    index_q;
  logic       [      RowWidth-1:0]                    base_q;
  position_t                                          position_q;
  logic                                               refill_q;
  logic                                               settling_q;
  logic                                               ram_ready_q;
  logic       [LaneIndexWidth-1:0]                    ram_lane_q;
  logic       [ LaneWordWidth-1:0]                    word_q;
  logic                                               write_q;
  logic       [      RowWidth-1:0]                    write_row_q;
  logic       [    InputLanes-1:0][LaneWordWidth-1:0] write_words_q;

  logic       [  CfgAddrWidth-1:0]                    word_addr;
  logic                                               write;
  logic                                               read;
  logic                                               busy;
  logic                                               port_free;
  logic                                               arm;
  logic                                               data_read;
  position_t                                          new_position;
  logic                                               position_write;
  logic                                               header;
  logic                                               start;
  logic                                               capture;
  logic                                               store;
  logic                                               last_word;
  logic       [      RowWidth-1:0]                    write_row;
  logic       [      RowWidth-1:0]                    read_row;
  logic                                               ram_read;
  logic                                               ram_write;
  logic                                               forward;
  logic       [  BeatRowWidth-1:0]                    ram_data;
  logic       [    InputLanes-1:0][LaneWordWidth-1:0] ram_words;
  logic       [ LaneWordWidth-1:0]                    word_now;
  logic       [  CfgDataWidth-1:0]                    read_value;

  // Decode the configuration access
  assign word_addr = {cfg.addr[CfgAddrWidth-1:2], 2'b00};
  assign write = cfg.valid && cfg.write;
  assign read = cfg.valid && !cfg.write;
  assign port_free = state_q == SpyIdle || state_q == SpyFrozen;
  assign busy = !port_free || settling_q;
  assign arm = write && word_addr == RegSpyControl && cfg.wdata[ControlArm];
  assign data_read = read && word_addr == RegSpyData && !busy;
  assign new_position = cfg.wdata[PositionWidth-1:0];
  assign position_write = write && word_addr == RegSpyAddr && new_position.lane <= LastLane &&
      new_position.beat <= LastBeat;

  // Start on a header beat, then store every beat of 64 crossings
  assign header = spy.tag.valid && spy.tag.beat == '0;
  assign start = state_q == SpyArmed && !arm && header &&
      (!at_crossing_q || spy.tag.crossing == start_q);
  assign capture = state_q == SpyCapturing && spy.tag.valid;
  assign last_word = capture && spy.tag.beat == LastBeat && index_q == '1;
  assign store = start || capture;

  // Place the beat in the row of its crossing
  always_comb begin
    if (start) begin
      write_row = '0;
    end else if (header) begin
      write_row = base_q + RowWidth'(BeatsPerCrossing);
    end else begin
      write_row = base_q + RowWidth'(spy.tag.beat);
    end
  end

  // Step the capture
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q    <= SpyIdle;
      settling_q <= 1'b0;
      index_q    <= '0;
      base_q     <= '0;
      first_q    <= '0;
    end else begin
      // Keep the buffer busy in the first frozen cycle, while the read word is refilled, so that
      // no read of SPY_DATA is answered with the word read before the capture.
      settling_q <= last_word && !arm;

      if (arm) begin
        state_q <= SpyArmed;
      end else if (start) begin
        state_q <= SpyCapturing;
      end else if (last_word) begin
        state_q <= SpyFrozen;
      end

      if (start) begin
        index_q <= '0;
        base_q  <= '0;
        first_q <= spy.tag.crossing;
      end else if (capture && header) begin
        index_q <= index_q + 1'b1;
        base_q  <= write_row;
      end
    end
  end

  // Hold the settings and the read position
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      at_crossing_q <= 1'b0;
      start_q       <= '0;
      position_q    <= '0;
    end else begin
      if (write && word_addr == RegSpyControl) at_crossing_q <= cfg.wdata[ControlAtCrossing];
      if (write && word_addr == RegSpyStart) start_q <= cfg.wdata[CrossingWidth-1:0];
      if (position_write) begin
        position_q <= new_position;
      end else if (data_read) begin
        position_q <= step_position(position_q);
      end
    end
  end

  // Refill the read word after every move of the position and when a capture ends. The port
  // belongs to the capture while armed or capturing, so the refill waits for it.
  assign ram_read = refill_q && port_free;
  assign read_row = RowWidth'({position_q.crossing, 3'b000}) +
      RowWidth'({position_q.crossing, 1'b0}) + RowWidth'(position_q.beat);
  assign forward = write_q && read_row == write_row_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      refill_q    <= 1'b1;
      ram_ready_q <= 1'b0;
      ram_lane_q  <= '0;
    end else begin
      if (position_write || data_read || last_word) begin
        refill_q <= 1'b1;
      end else if (ram_read) begin
        refill_q <= 1'b0;
      end
      ram_ready_q <= ram_read && !forward;
      if (ram_read) ram_lane_q <= position_q.lane;
    end
  end

  l1c_ram_sp #(
      .Depth(SpyRows),
      .Width(BeatRowWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_write || ram_read),
      .we_i   (ram_write),
      .addr_i (ram_write ? write_row_q : read_row),
      .wdata_i(write_words_q),
      .rdata_o(ram_data)
  );

  // Keep the addressed lane word. A read two cycles after a position write finds the word still
  // in the RAM output, so it is passed through. A refill of the row that waits to be written
  // takes the word from the write flops instead.
  assign ram_words = ram_data;
  assign word_now  = ram_ready_q ? ram_words[ram_lane_q] : word_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else if (ram_read && forward) begin
      word_q <= write_words_q[position_q.lane];
    end else begin
      word_q <= word_now;
    end
  end

  // Write each stored beat one cycle later from flops of its own. A port never drives a macro
  // pin directly, because the macro clock arrives late enough to break hold at the fast corner.
  // A refill read takes the port first, and the write waits in the flops.
  assign ram_write = write_q && !ram_read;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else if (store) begin
      write_q <= 1'b1;
    end else if (ram_write) begin
      write_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) begin
      write_row_q   <= write_row;
      write_words_q <= spy.word;
    end
  end

  // Select the read value
  always_comb begin
    read_value = '0;
    unique case (word_addr)
      RegSpyControl: read_value[ControlAtCrossing] = at_crossing_q;
      RegSpyStart: read_value[CrossingWidth-1:0] = start_q;
      RegSpyStatus: begin
        read_value[StatusArmed] = state_q == SpyArmed;
        read_value[StatusCapturing] = state_q == SpyCapturing || settling_q;
        read_value[StatusFrozen] = state_q == SpyFrozen && !settling_q;
        read_value[StatusFirstLsb+:CrossingWidth] = first_q;
      end
      RegSpyAddr: read_value[PositionWidth-1:0] = position_q;
      RegSpyData: begin
        if (!busy)
          read_value = position_q.upper ? word_now[HalfWidth+:HalfWidth] : word_now[0+:HalfWidth];
      end
      default: read_value = '0;
    endcase
  end

  // Answer reads in the next cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_rdata_o <= '0;
    end else if (read) begin
      cfg_rdata_o <= read_value;
    end else begin
      cfg_rdata_o <= '0;
    end
  end

  assign busy_o = busy;

endmodule
