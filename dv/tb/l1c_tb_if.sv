// Testbench port bundle

interface l1c_tb_if;
  import l1c_pkg::*;

  logic                                       clk_i;
  logic                                       rst_ni;
  logic [  InputLanes-1:0]                    rx_valid_i;
  logic [  InputLanes-1:0]                    rx_ctrl_i;
  logic [  InputLanes-1:0][LaneWordWidth-1:0] rx_data_i;
  logic [ OutputLanes-1:0]                    tx_valid_o;
  logic [ OutputLanes-1:0]                    tx_ctrl_o;
  logic [ OutputLanes-1:0][LaneWordWidth-1:0] tx_data_o;
  logic                                       fc_valid_i;
  logic [             7:0]                    fc_word_i;
  logic                                       busy_o;
  logic                                       m_axis_tvalid_o;
  logic                                       m_axis_tready_i;
  logic [   AxisWidth-1:0]                    m_axis_tdata_o;
  logic                                       m_axis_tlast_o;
  logic                                       psel_i;
  logic                                       penable_i;
  logic                                       pwrite_i;
  logic [CfgAddrWidth-1:0]                    paddr_i;
  logic [CfgDataWidth-1:0]                    pwdata_i;
  logic [             3:0]                    pstrb_i;
  logic [CfgDataWidth-1:0]                    prdata_o;
  logic                                       pready_o;
  logic                                       pslverr_o;

  // Testbench cover events
  logic [            24:0]                    tb_cover;
  logic [             9:0]                    tb_cover_readout;
  logic [             3:0]                    tb_cover_rates;
  logic [             9:0]                    tb_cover_pending;
  logic [            15:0]                    tb_cover_edges;
  logic [             3:0]                    tb_cover_busy;
  logic [            27:0]                    tb_cover_enable;
  logic [            15:0]                    tb_cover_timing;
endinterface
