// Rejection settings of a column group

module l1c_tower_cal_reject
  import l1c_pkg::*;
  import l1c_tower_cal_pkg::*;
#(
    parameter int unsigned FirstColumn = 0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      cfg_valid_i,
    input  logic                      cfg_write_i,
    input  address_t                  cfg_addr_i,
    input  word_t                     cfg_wdata_i,
    input  logic                      cfg_bank_i,
    output word_t                     cfg_rdata_o,
    output reject_table_t [Banks-1:0] reject_o
);

  localparam int unsigned Registers = Kinds + 1;
  localparam int unsigned CeilingRegister = Kinds;
  localparam int unsigned CeilingBits = Kinds * RawWidth;

  typedef logic [Banks-1:0][Registers-1:0] register_flags_t;

  // Decode the register access
  logic            [Registers-1:0] hit;
  register_flags_t                 addressed;

  assign hit[KindEcal] = cfg_addr_i == RejectEcalAddress;
  assign hit[KindHcal] = cfg_addr_i == RejectHcalAddress;
  assign hit[CeilingRegister] = cfg_addr_i == RejectCeilingAddress;

  always_comb begin
    addressed = '0;
    addressed[cfg_bank_i] = hit;
  end

  // Register the write
  // The write lands two cycles after its access, as in the calibration tables, and only the
  // group's own mask bits are kept.
  register_flags_t                                 write_q;
  logic            [PartColumns-1:0]               write_mask_q;
  logic            [      Kinds-1:0][RawWidth-1:0] write_ceiling_q;

  logic                                            unused_wdata;

  assign unused_wdata = ^cfg_wdata_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= (cfg_valid_i && cfg_write_i) ? addressed : '0;
    end
    write_mask_q    <= cfg_wdata_i[FirstColumn+:PartColumns];
    write_ceiling_q <= cfg_wdata_i[CeilingBits-1:0];
  end

  // Write the settings
  reject_table_t [Banks-1:0] reject_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reject_q <= {Banks{RejectReset}};
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        for (int kind = 0; kind < Kinds; kind++) begin
          if (write_q[bank][kind]) begin
            reject_q[bank].mask[kind] <= write_mask_q;
          end
        end
        if (write_q[bank][CeilingRegister]) begin
          reject_q[bank].ceiling <= write_ceiling_q;
        end
      end
    end
  end

  assign reject_o = reject_q;

  // Read the addressed register
  // Every group returns its own mask bits, and the ceilings come from the first group only.
  word_t read_word;

  always_comb begin
    read_word = '0;
    for (int kind = 0; kind < Kinds; kind++) begin
      read_word[FirstColumn+:PartColumns] |=
          reject_q[cfg_bank_i].mask[kind] & {PartColumns{hit[kind]}};
    end
    if (FirstColumn == 0) begin
      read_word[CeilingBits-1:0] |=
          reject_q[cfg_bank_i].ceiling & {CeilingBits{hit[CeilingRegister]}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_rdata_o <= '0;
    end else if (cfg_valid_i && !cfg_write_i) begin
      cfg_rdata_o <= read_word;
    end else begin
      cfg_rdata_o <= '0;
    end
  end

endmodule
