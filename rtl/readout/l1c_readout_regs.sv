// Readout registers and counters

module l1c_readout_regs
  import l1c_pkg::*;
  import l1c_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration bus
    input  logic                    cfg_valid_i,
    input  logic                    cfg_write_i,
    input  logic [CfgAddrWidth-1:0] cfg_addr_i,
    input  logic [CfgDataWidth-1:0] cfg_wdata_i,
    output logic [CfgDataWidth-1:0] cfg_rdata_o,

    // Settings
    output logic          [LatencyWidth-1:0] latency_o,
    output window_field_t                    length_o,
    output window_field_t                    pre_o,
    output logic          [  LevelWidth-1:0] high_o,
    output logic          [  LevelWidth-1:0] low_o,

    // Counted events
    input logic drop_i,
    input logic no_data_sent_i
);

  typedef enum logic [2:0] {
    SelNone,
    SelLatency,
    SelWindow,
    SelLevels,
    SelDropped,
    SelNoData
  } select_e;

  select_e select;
  logic write;
  logic [CounterWidth-1:0] dropped_q;
  logic [CounterWidth-1:0] no_data_q;
  logic [CfgDataWidth-1:0] read_value;

  // Byte lanes and upper data bits belong to no readout register
  logic unused_bits;
  assign unused_bits = ^{cfg_addr_i[1:0], cfg_wdata_i[CfgDataWidth-1:LevelLowLsb+LevelWidth]};

  // Decode the word address
  always_comb begin
    case (cfg_addr_i[CfgAddrWidth-1:2])
      RegL1aLatency[CfgAddrWidth-1:2]: select = SelLatency;
      RegWindow[CfgAddrWidth-1:2]:     select = SelWindow;
      RegBusyLevels[CfgAddrWidth-1:2]: select = SelLevels;
      RegCntDropped[CfgAddrWidth-1:2]: select = SelDropped;
      RegCntNoData[CfgAddrWidth-1:2]:  select = SelNoData;
      default:                         select = SelNone;
    endcase
  end

  assign write = cfg_valid_i && cfg_write_i;

  // Settings
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      latency_o <= LatencyReset;
      length_o  <= LengthReset;
      pre_o     <= PreReset;
      high_o    <= HighReset;
      low_o     <= LowReset;
    end else if (write) begin
      if (select == SelLatency) latency_o <= cfg_wdata_i[LatencyWidth-1:0];
      if (select == SelWindow) begin
        length_o <= cfg_wdata_i[WindowLengthLsb+:WindowFieldWidth];
        pre_o    <= cfg_wdata_i[WindowPreLsb+:WindowFieldWidth];
      end
      if (select == SelLevels) begin
        high_o <= cfg_wdata_i[LevelWidth-1:0];
        low_o  <= cfg_wdata_i[LevelLowLsb+:LevelWidth];
      end
    end
  end

  // Count, saturate, clear on any write
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dropped_q <= '0;
      no_data_q <= '0;
    end else begin
      if (write && select == SelDropped) dropped_q <= '0;
      else if (drop_i && dropped_q != '1) dropped_q <= dropped_q + 1'b1;

      if (write && select == SelNoData) no_data_q <= '0;
      else if (no_data_sent_i && no_data_q != '1) no_data_q <= no_data_q + 1'b1;
    end
  end

  // Select the read value
  always_comb begin
    read_value = '0;
    case (select)
      SelLatency: read_value[LatencyWidth-1:0] = latency_o;
      SelWindow: begin
        read_value[WindowLengthLsb+:WindowFieldWidth] = length_o;
        read_value[WindowPreLsb+:WindowFieldWidth] = pre_o;
      end
      SelLevels: begin
        read_value[LevelWidth-1:0] = high_o;
        read_value[LevelLowLsb+:LevelWidth] = low_o;
      end
      SelDropped: read_value[CounterWidth-1:0] = dropped_q;
      SelNoData:  read_value[CounterWidth-1:0] = no_data_q;
      default:    read_value = '0;
    endcase
  end

  // Answer reads in the next cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) cfg_rdata_o <= '0;
    else if (cfg_valid_i && !cfg_write_i) cfg_rdata_o <= read_value;
    else cfg_rdata_o <= '0;
  end

endmodule
