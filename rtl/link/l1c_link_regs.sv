// Link receiver registers and counters

module l1c_link_regs
  import l1c_pkg::*;
  import l1c_link_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  logic                    req_valid_i,
    input  logic                    req_write_i,
    // Bits 1:0 of the byte address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CfgAddrWidth-1:0] req_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [CfgDataWidth-1:0] req_wdata_i,
    output logic [CfgDataWidth-1:0] rdata_o,

    // Lane events and state
    input logic [InputLanes-1:0] header_error_i,
    input logic [InputLanes-1:0] lock_loss_i,
    input logic [InputLanes-1:0] late_i,
    input logic [InputLanes-1:0] crc_error_i,
    input logic [InputLanes-1:0] locked_i,
    input logic [InputLanes-1:0] lane_aligned_i,
    input logic [InputLanes-1:0] out_of_alignment_i,

    // Settings
    output logic        [InputLanes-1:0] mask_o,
    output lock_count_t                  verify_o,
    output lock_count_t                  loss_o,
    output timeout_t                     timeout_o
);

  localparam int unsigned CounterWidth = LaneCounterWidth;
  localparam int unsigned LaneIndexWidth = $clog2(InputLanes);
  localparam int unsigned GroupLanes = 8;
  localparam int unsigned Groups = (InputLanes + GroupLanes - 1) / GroupLanes;
  localparam int unsigned GroupCountWidth = $clog2(GroupLanes + 1);
  localparam int unsigned TotalWidth = $clog2(InputLanes + 1);
  localparam logic [CfgAddrWidth-1:0] LaneCountersEnd =
      RegLaneCounters + CfgAddrWidth'(LaneCounterStride * InputLanes);

  typedef logic [CounterWidth-1:0] counter_t;

  // Decode the word address
  logic        [  CfgAddrWidth-1:0] word_addr;
  logic                             lane_select;
  logic        [LaneIndexWidth-1:0] lane_index;
  lane_field_e                      lane_field;
  logic                             write;

  assign word_addr = {req_addr_i[CfgAddrWidth-1:2], 2'b00};
  assign lane_select = word_addr >= RegLaneCounters && word_addr < LaneCountersEnd;
  assign lane_index = LaneIndexWidth'((word_addr - RegLaneCounters) >> $clog2(LaneCounterStride));
  assign lane_field = lane_field_e'(word_addr[3:2]);
  assign write = req_valid_i && req_write_i;

  // Hold the configuration registers
  lock_config_t lock_config_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_o        <= LaneMaskReset;
      lock_config_q <= LockConfigReset;
    end else if (write) begin
      if (word_addr == RegLaneMask) begin
        mask_o <= req_wdata_i[InputLanes-1:0];
      end
      if (word_addr == RegLockConfig) begin
        lock_config_q             <= req_wdata_i;
        lock_config_q.unused_high <= '0;
        lock_config_q.unused_low  <= '0;
      end
    end
  end

  assign verify_o  = lock_config_q.verify;
  assign loss_o    = lock_config_q.loss;
  assign timeout_o = lock_config_q.timeout;

  // Count lane events, any write clears
  counter_t [InputLanes-1:0][LaneCounters-1:0] lane_count_q;
  logic     [InputLanes-1:0][LaneCounters-1:0] lane_event;

  always_comb begin
    for (int unsigned lane = 0; lane < InputLanes; lane++) begin
      lane_event[lane][FieldCrc]      = crc_error_i[lane];
      lane_event[lane][FieldHeader]   = header_error_i[lane];
      lane_event[lane][FieldLockLoss] = lock_loss_i[lane];
      lane_event[lane][FieldLate]     = late_i[lane];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lane_count_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < InputLanes; lane++) begin
        for (int unsigned field = 0; field < LaneCounters; field++) begin
          if (write && lane_select && lane_index == LaneIndexWidth'(lane) &&
              lane_field == lane_field_e'(field)) begin
            lane_count_q[lane][field] <= '0;
          end else if (lane_event[lane][field] && lane_count_q[lane][field] != '1) begin
            lane_count_q[lane][field] <= lane_count_q[lane][field] + 1'b1;
          end
        end
      end
    end
  end

  // Count lanes out of alignment, eight lanes per group first, the last group padded with zeros
  logic [Groups*GroupLanes-1:0]                      out_of_alignment;
  logic [           Groups-1:0][GroupCountWidth-1:0] group_count_q;

  assign out_of_alignment = (Groups * GroupLanes)'(out_of_alignment_i);

  logic     [TotalWidth-1:0] group_total;
  logic     [CounterWidth:0] alignment_sum;
  counter_t                  alignment_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      group_count_q <= '0;
    end else begin
      for (int unsigned group = 0; group < Groups; group++) begin
        group_count_q[group] <=
            GroupCountWidth'($countones(out_of_alignment[group*GroupLanes+:GroupLanes]));
      end
    end
  end

  // Sum the groups narrow first, so the fourth group adds no wide adder to the path
  always_comb begin
    group_total = '0;
    for (int unsigned group = 0; group < Groups; group++) begin
      group_total = group_total + TotalWidth'(group_count_q[group]);
    end
    alignment_sum = {1'b0, alignment_count_q} + (CounterWidth + 1)'(group_total);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alignment_count_q <= '0;
    end else if (write && word_addr == RegCntAlignment) begin
      alignment_count_q <= '0;
    end else if (alignment_sum[CounterWidth]) begin
      alignment_count_q <= '1;
    end else begin
      alignment_count_q <= alignment_sum[CounterWidth-1:0];
    end
  end

  // Answer reads one cycle after the request
  logic [CfgDataWidth-1:0] rdata;

  always_comb begin
    rdata = '0;
    if (req_valid_i && !req_write_i) begin
      if (lane_select) begin
        rdata = CfgDataWidth'(lane_count_q[lane_index][lane_field]);
      end else begin
        unique case (word_addr)
          RegLaneMask:     rdata = CfgDataWidth'(mask_o);
          RegLockConfig:   rdata = CfgDataWidth'(lock_config_q);
          RegLaneLocked:   rdata = CfgDataWidth'(locked_i);
          RegLaneAligned:  rdata = CfgDataWidth'(lane_aligned_i);
          RegCntAlignment: rdata = CfgDataWidth'(alignment_count_q);
          default:         rdata = '0;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_o <= '0;
    end else begin
      rdata_o <= rdata;
    end
  end

endmodule
