// Stub unit on the configuration bus

module tb_ctrl_stub_unit
  import l1c_pkg::*;
  import tb_ctrl_pkg::*;
#(
    parameter logic [StubEntries-1:0] Own = '0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic                    write_i,
    input  logic [CfgAddrWidth-1:0] addr_i,
    input  logic [CfgDataWidth-1:0] wdata_i,
    input  logic                    bank_i,
    output logic [CfgDataWidth-1:0] rdata_o
);
  logic [CfgDataWidth-1:0] value_q[2][StubEntries];

  // Find the entry of an address
  function automatic int find_entry(logic [CfgAddrWidth-1:0] addr);
    for (int entry = 0; entry < StubEntries; entry++) begin
      if (Own[entry] && StubAddr[entry] == addr) return entry;
    end
    return -1;
  endfunction

  // Answer reads one cycle later and apply writes
  always_ff @(posedge clk_i) begin
    int entry;
    int bank;
    if (!rst_ni) begin
      rdata_o <= '0;
      for (int index = 0; index < StubEntries; index++) begin
        value_q[0][index] <= StubReset[index];
        value_q[1][index] <= StubReset[index];
      end
    end else begin
      rdata_o <= '0;
      if (valid_i) begin
        entry = find_entry(addr_i);
        bank  = StubBanked[entry<0?0 : entry] ? int'(bank_i) : 0;
        if (addr_i[1:0] != 2'b00) $error("stub: unaligned bus address %h", addr_i);
        if (entry >= 0) begin
          if (!write_i) begin
            rdata_o <= value_q[bank][entry];
          end else if (StubCounter[entry]) begin
            value_q[bank][entry] <= '0;
          end else begin
            value_q[bank][entry] <= wdata_i;
          end
        end
      end
    end
  end

endmodule
