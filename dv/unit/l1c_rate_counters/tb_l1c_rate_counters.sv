// Rate counter testbench

module tb_l1c_rate_counters;
  import l1c_pkg::*;
  import l1c_ctrl_pkg::*;

  localparam int CrossingEdges = 10;
  localparam int OrbitLength = 3564;
  localparam int CoreDeposits = 18 * 28;
  localparam longint unsigned ResultFull = 64'hFFFF_FFFF;
  localparam int HoldOrbits = 8;
  localparam int ReportOrbits = 500;
  localparam longint unsigned WatchdogCycles = 90_000_000;

  // Each crossing carries its record at edge 0 and, on the last crossing of an orbit, a BC0 at
  // edge 5. Every record therefore lies well clear of a closing BC0 and counts in one known interval.
  localparam int RecordEdge = 0;
  localparam int Bc0Edge = 5;

  localparam local_reg_e ResultRegisters[10] = '{
      LocalRateStatus,
      LocalRateJet,
      LocalRateEgamma,
      LocalRateTau,
      LocalRateL1a,
      LocalRateEvents,
      LocalRateDropped,
      LocalRateBusy,
      LocalRateRejectEcal,
      LocalRateRejectHcal
  };

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  local_reg_e           select = LocalNone;
  logic                 write = 1'b0;
  logic          [31:0] wdata = '0;
  logic          [31:0] rdata;
  logic                 bc0 = 1'b0;
  logic                 record_valid = 1'b0;
  timing_count_t        rejected_ecal = '0;
  timing_count_t        rejected_hcal = '0;
  int                   errors = 0;

  always #1 clk = ~clk;

  l1c_rate_counters dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .select_i       (select),
      .write_i        (write),
      .wdata_i        (wdata),
      .rdata_o        (rdata),
      .bc0_i          (bc0),
      .l1a_i          (1'b0),
      .dropped_i      (1'b0),
      .event_sent_i   (1'b0),
      .busy_i         (1'b0),
      .record_valid_i (record_valid),
      .jet_et_i       ('0),
      .egamma_et_i    ('0),
      .tau_et_i       ('0),
      .rejected_ecal_i(rejected_ecal),
      .rejected_hcal_i(rejected_hcal)
  );

  // Crossing source: rejected counts on every crossing, one BC0 an orbit, nothing else
  bit            running = 0;
  int            crossing_edge = 0;
  int            crossing = 0;
  int            switch_crossing = 0;
  timing_count_t ecal_before = '0;
  timing_count_t hcal_before = '0;
  timing_count_t ecal_after = '0;
  timing_count_t hcal_after = '0;

  always @(negedge clk) begin
    record_valid = 1'b0;
    bc0 = 1'b0;
    if (running) begin
      if (crossing_edge == RecordEdge) begin
        record_valid = 1'b1;
        rejected_ecal = crossing < switch_crossing ? ecal_before : ecal_after;
        rejected_hcal = crossing < switch_crossing ? hcal_before : hcal_after;
      end
      if (crossing_edge == Bc0Edge && crossing % OrbitLength == OrbitLength - 1) bc0 = 1'b1;
      crossing_edge++;
      if (crossing_edge == CrossingEdges) begin
        crossing_edge = 0;
        crossing++;
      end
    end
  end

  function automatic logic [31:0] saturate(longint unsigned sum);
    return sum > ResultFull ? 32'hFFFF_FFFF : 32'(sum);
  endfunction

  // Read RATE_STATUS and every result, and compare them with the values of the specification
  task automatic check_results(string label, int intervals, logic [31:0] ecal, logic [31:0] hcal);
    logic [31:0] expected;
    foreach (ResultRegisters[index]) begin
      case (ResultRegisters[index])
        LocalRateStatus:     expected = 32'(intervals % 65536);
        LocalRateRejectEcal: expected = ecal;
        LocalRateRejectHcal: expected = hcal;
        default:             expected = '0;
      endcase
      select = ResultRegisters[index];
      @(negedge clk);
      if (rdata !== expected) begin
        errors++;
        $display("ERROR at crossing %0d: %s, %s reads %h, expected %h", crossing, label,
                 select.name(), rdata, expected);
      end
    end
    select = LocalNone;
    $display("[%0d] %s: %0d intervals, rejected ECAL %0d HCAL %0d", crossing, label, intervals,
             ecal, hcal);
  endtask

  task automatic write_register(local_reg_e target, logic [31:0] data);
    select = target;
    write = 1'b1;
    wdata = data;
    @(negedge clk);
    write = 1'b0;
    select = LocalNone;
  endtask

  // Watchdog
  initial begin
    #(2 * WatchdogCycles);
    $display("FAIL tb_l1c_rate_counters: watchdog at crossing %0d", crossing);
    $fatal(1, "watchdog");
  end

  initial begin
    int          fill_crossings;
    int          fill_orbits;
    int          orbits;
    int          long_start;
    int          next_start;
    logic [31:0] first;
    logic [31:0] full;
    logic [31:0] next_ecal;
    logic [31:0] next_hcal;

    // Size the long interval from the largest count of a crossing
    fill_crossings = int'((ResultFull + CoreDeposits) / CoreDeposits);
    fill_orbits = (fill_crossings + OrbitLength - 1) / OrbitLength;
    orbits = fill_orbits + HoldOrbits;
    long_start = OrbitLength;
    next_start = long_start + orbits * OrbitLength;
    switch_crossing = next_start;
    ecal_before = timing_count_t'(CoreDeposits);
    hcal_before = timing_count_t'(CoreDeposits);
    ecal_after = timing_count_t'(CoreDeposits);
    hcal_after = 1;
    first = saturate(longint'(OrbitLength) * CoreDeposits);
    full = saturate(longint'(orbits) * OrbitLength * CoreDeposits);
    next_ecal = saturate(longint'(OrbitLength) * ecal_after);
    next_hcal = saturate(longint'(OrbitLength) * hcal_after);
    $display("[0] tb_l1c_rate_counters start: %0d rejected deposits a crossing fill a result in %0d crossings, interval of %0d orbits of %0d crossings",
             CoreDeposits, fill_crossings, orbits, OrbitLength);
    if (full != 32'hFFFF_FFFF) begin
      errors++;
      $display("ERROR: an interval of %0d orbits does not fill a result", orbits);
    end

    // Reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check_results("after reset", 0, 0, 0);

    // Close the first interval, of one orbit, and open the long one
    write_register(LocalRateInterval, 32'(orbits));
    running = 1;
    wait (crossing >= long_start + 2);
    check_results("after the first orbit", 1, first, first);

    // Run the long interval past the fill, then ask for one orbit next
    for (int orbit = ReportOrbits; orbit < fill_orbits; orbit += ReportOrbits) begin
      wait (crossing >= long_start + orbit * OrbitLength);
      $display("[%0d] %0d orbits of the long interval", crossing, orbit);
    end
    wait (crossing >= long_start + fill_crossings + 2);
    check_results("past the fill", 1, first, first);
    write_register(LocalRateInterval, 32'h1);

    // Both results read all ones from the copy through the next interval
    wait (crossing >= next_start + 2);
    check_results("after the long interval", 2, full, full);
    wait (crossing >= next_start + OrbitLength / 2);
    check_results("halfway through the next interval", 2, full, full);
    wait (crossing >= next_start + OrbitLength - 2);
    check_results("before the next close", 2, full, full);

    // The next interval counts again from zero
    wait (crossing >= next_start + OrbitLength + 2);
    check_results("after the next interval", 3, next_ecal, next_hcal);

    running = 0;
    repeat (4) @(negedge clk);
    if (errors == 0) begin
      $display("PASS tb_l1c_rate_counters");
      $finish;
    end else begin
      $display("FAIL tb_l1c_rate_counters: %0d errors", errors);
      $fatal(1, "test failed");
    end
  end

endmodule
