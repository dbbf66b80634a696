// RAM wrapper testbench

module tb_l1c_ram_dp;

  localparam int unsigned Cases = 8;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned ReportEvery = 5000;
  localparam int unsigned FlopBits = 4096;
`ifdef SYNTHESIS
  localparam bit Synthesis = 1'b1;
`else
  localparam bit Synthesis = 1'b0;
`endif

  // Geometry of each case: a small array read in the same cycle, the descriptor queue, a result
  // store, a small registered array, three arrays that map to 32, 64 and 128 word macros in
  // synthesis, and the elastic buffer, which is put in macros below the flop limit
  localparam int unsigned CaseDepth[Cases] = '{32, 32, 2, 16, 32, 48, 300, 32};
  localparam int unsigned CaseWidth[Cases] = '{64, 99, 400, 40, 200, 100, 20, 64};
  localparam int unsigned CaseLatency[Cases] = '{0, 0, 0, 1, 1, 1, 1, 1};
  localparam bit CaseForceMacros[Cases] = '{0, 0, 0, 0, 0, 0, 0, 1};

  logic clk = 1'b0;
  logic run = 1'b0;
  int unsigned checks[Cases];
  int unsigned collisions[Cases];
  int unsigned errors[Cases];
  logic [Cases-1:0] macros;

  always #1 clk = ~clk;

  for (genvar index = 0; index < Cases; index++) begin : g_case
    tb_ram_dp_case #(
        .Depth      (CaseDepth[index]),
        .Width      (CaseWidth[index]),
        .ReadLatency(CaseLatency[index]),
        .ForceMacros(CaseForceMacros[index]),
        .Stream     (index)
    ) u_case (
        .clk_i       (clk),
        .run_i       (run),
        .checks_o    (checks[index]),
        .collisions_o(collisions[index]),
        .errors_o    (errors[index]),
        .macros_o    (macros[index])
    );
  end

  initial begin
    int unsigned total_errors;
    int unsigned total_checks;
    string mapping;
    string size;
    int seed;

    mapping = Synthesis ? "synthesis" : "simulation";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_l1c_ram_dp: seed %0d, %0d cases, %0d cycles each, %s mapping", seed, Cases,
             Cycles, mapping);
    repeat (4) @(posedge clk);
    run <= 1'b1;

    // Run the traffic
    for (int unsigned cycle = 1; cycle <= Cycles; cycle++) begin
      @(posedge clk);
      if (cycle % ReportEvery == 0) begin
        total_errors = 0;
        for (int unsigned index = 0; index < Cases; index++) begin
          total_errors += errors[index];
        end
        $display("[%0t] cycle %0d, %0d errors so far", $time, cycle, total_errors);
      end
    end
    run <= 1'b0;
    @(negedge clk);

    // Report each case
    total_errors = 0;
    total_checks = 0;
    for (int unsigned index = 0; index < Cases; index++) begin
      size = macros[index] ? "macros" : "flops";
      $display(
          "  %0d x %0d, read latency %0d, %s: %0d reads checked, %0d against a write, %0d errors",
          CaseDepth[index], CaseWidth[index], CaseLatency[index], size, checks[index],
          collisions[index], errors[index]);
      total_errors += errors[index];
      total_checks += checks[index];
      if (checks[index] == 0 || collisions[index] == 0) begin
        $display("  case %0d checked no read or no collision", index);
        total_errors++;
      end
      if (macros[index] != (Synthesis &&
          (CaseForceMacros[index] || CaseDepth[index] * CaseWidth[index] > FlopBits))) begin
        $display("  case %0d has the wrong mapping", index);
        total_errors++;
      end
    end

    if (total_errors == 0) begin
      $display("tb_l1c_ram_dp: %0d reads match", total_checks);
      $display("PASS tb_l1c_ram_dp");
      $finish;
    end else begin
      $display("FAIL tb_l1c_ram_dp: %0d errors", total_errors);
      $fatal(1);
    end
  end

endmodule
