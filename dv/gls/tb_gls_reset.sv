// Gate-level reset from X

module tb_gls_reset;
  import l1c_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned RunCycles = 200;

  l1c_tb_if tb_if ();

  int errors = 0;

  `include "l1c_tb_dut.svh"

  // Report a control output that is not 0 or 1
  task automatic check_known(input string phase, input int cycle);
    logic [4:0] controls;
    controls = {
      tb_if.busy_o, tb_if.pready_o, tb_if.pslverr_o, tb_if.m_axis_tvalid_o, tb_if.m_axis_tlast_o
    };
    if ($isunknown(controls) || $isunknown(tb_if.tx_valid_o) || $isunknown(tb_if.tx_ctrl_o)) begin
      errors++;
      if (errors <= 10) begin
        $display(
            "[gls] FAIL: %s cycle %0d: busy %b pready %b pslverr %b tvalid %b tlast %b tx_valid %b tx_ctrl %b",
            phase, cycle, tb_if.busy_o, tb_if.pready_o, tb_if.pslverr_o, tb_if.m_axis_tvalid_o,
            tb_if.m_axis_tlast_o, tb_if.tx_valid_o, tb_if.tx_ctrl_o);
      end
    end
  endtask

  // Clock, 400 MHz
  initial begin
    tb_if.clk_i = 1'b0;
    forever #1.25 tb_if.clk_i = ~tb_if.clk_i;
  end

  initial begin
    // Hold every input known and idle, the design itself starts from X
    tb_if.rst_ni = 1'b0;
    tb_if.rx_valid_i = '0;
    tb_if.rx_ctrl_i = '0;
    tb_if.rx_data_i = '0;
    tb_if.fc_valid_i = 1'b0;
    tb_if.fc_word_i = '0;
    tb_if.m_axis_tready_i = 1'b1;
    tb_if.psel_i = 1'b0;
    tb_if.penable_i = 1'b0;
    tb_if.pwrite_i = 1'b0;
    tb_if.paddr_i = '0;
    tb_if.pwdata_i = '0;
    tb_if.pstrb_i = '0;

    // Reset
    $display("[gls] reset for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(posedge tb_if.clk_i);
    @(negedge tb_if.clk_i);
    check_known("reset", ResetCycles);
    if (tb_if.busy_o !== 1'b1 || tb_if.pready_o !== 1'b0 || tb_if.m_axis_tvalid_o !== 1'b0 || tb_if.tx_valid_o !== '0) begin
      errors++;
      $display("[gls] FAIL: in reset busy %b pready %b tvalid %b tx_valid %b", tb_if.busy_o,
               tb_if.pready_o, tb_if.m_axis_tvalid_o, tb_if.tx_valid_o);
    end

    // Run out of reset with idle inputs
    tb_if.rst_ni = 1'b1;
    $display("[gls] out of reset, checking %0d cycles", RunCycles);
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge tb_if.clk_i);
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
