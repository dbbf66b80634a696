// Gate-level reset from X

module tb_gls_reset;
  import l1c_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned RunCycles = 200;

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

  int                                         errors = 0;

  l1c_top dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rx_valid_i     (rx_valid_i),
      .rx_ctrl_i      (rx_ctrl_i),
      .rx_data_i      (rx_data_i),
      .tx_valid_o     (tx_valid_o),
      .tx_ctrl_o      (tx_ctrl_o),
      .tx_data_o      (tx_data_o),
      .fc_valid_i     (fc_valid_i),
      .fc_word_i      (fc_word_i),
      .busy_o         (busy_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o)
  );

  // Report a control output that is not 0 or 1
  task automatic check_known(input string phase, input int cycle);
    logic [4:0] controls;
    controls = {busy_o, pready_o, pslverr_o, m_axis_tvalid_o, m_axis_tlast_o};
    if ($isunknown(controls) || $isunknown(tx_valid_o) || $isunknown(tx_ctrl_o)) begin
      errors++;
      if (errors <= 10) begin
        $display(
            "[gls] FAIL: %s cycle %0d: busy %b pready %b pslverr %b tvalid %b tlast %b tx_valid %b tx_ctrl %b",
            phase, cycle, busy_o, pready_o, pslverr_o, m_axis_tvalid_o, m_axis_tlast_o, tx_valid_o,
            tx_ctrl_o);
      end
    end
  endtask

  // Clock, 400 MHz
  initial begin
    clk_i = 1'b0;
    forever #1.25 clk_i = ~clk_i;
  end

  initial begin
    // Hold every input known and idle, the design itself starts from X
    rst_ni = 1'b0;
    rx_valid_i = '0;
    rx_ctrl_i = '0;
    rx_data_i = '0;
    fc_valid_i = 1'b0;
    fc_word_i = '0;
    m_axis_tready_i = 1'b1;
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = '0;
    pwdata_i = '0;
    pstrb_i = '0;

    // Reset
    $display("[gls] reset for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i);
    check_known("reset", ResetCycles);
    if (busy_o !== 1'b1 || pready_o !== 1'b0 || m_axis_tvalid_o !== 1'b0 || tx_valid_o !== '0) begin
      errors++;
      $display("[gls] FAIL: in reset busy %b pready %b tvalid %b tx_valid %b", busy_o, pready_o,
               m_axis_tvalid_o, tx_valid_o);
    end

    // Run out of reset with idle inputs
    rst_ni = 1'b1;
    $display("[gls] out of reset, checking %0d cycles", RunCycles);
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk_i);
      check_known("run", cycle);
    end

    if (errors == 0) begin
      $display("[gls] PASS: every control output known in reset and %0d cycles after", RunCycles);
    end else begin
      $display("[gls] FAIL: %0d cycles with an unknown control output", errors);
    end
    $finish;
  end
endmodule
