// Top on the testbench port bundle

// Include this inside a module that has an l1c_tb_if instance named tb_if. It is not a module
// with an interface port because Icarus, which runs the gate-level reset test, takes none.
l1c_top dut (
    .clk_i          (tb_if.clk_i),
    .rst_ni         (tb_if.rst_ni),
    .rx_valid_i     (tb_if.rx_valid_i),
    .rx_ctrl_i      (tb_if.rx_ctrl_i),
    .rx_data_i      (tb_if.rx_data_i),
    .tx_valid_o     (tb_if.tx_valid_o),
    .tx_ctrl_o      (tb_if.tx_ctrl_o),
    .tx_data_o      (tb_if.tx_data_o),
    .fc_valid_i     (tb_if.fc_valid_i),
    .fc_word_i      (tb_if.fc_word_i),
    .busy_o         (tb_if.busy_o),
    .m_axis_tvalid_o(tb_if.m_axis_tvalid_o),
    .m_axis_tready_i(tb_if.m_axis_tready_i),
    .m_axis_tdata_o (tb_if.m_axis_tdata_o),
    .m_axis_tlast_o (tb_if.m_axis_tlast_o),
    .psel_i         (tb_if.psel_i),
    .penable_i      (tb_if.penable_i),
    .pwrite_i       (tb_if.pwrite_i),
    .paddr_i        (tb_if.paddr_i),
    .pwdata_i       (tb_if.pwdata_i),
    .pstrb_i        (tb_if.pstrb_i),
    .prdata_o       (tb_if.prdata_o),
    .pready_o       (tb_if.pready_o),
    .pslverr_o      (tb_if.pslverr_o)
);
