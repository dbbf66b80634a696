// Jet sorter testbench

module tb_l1c_jet_sort;
  import l1c_pkg::*;

  localparam int unsigned Crossings = 4000;
  localparam int unsigned Latency = 8;
  localparam int unsigned ReportEvery = 500;
  localparam longint unsigned WatchdogEdges = 64'(Crossings) * 20 + 1000;
  localparam int unsigned CorePhi = CoreRows;
  localparam int unsigned CoreEta = CoreColumns;

  typedef object_t [ObjectsPerClass-1:0] objects_t;
  typedef jet_cand_t [JetSlots-1:0] slots_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned edge_count = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;

  objects_t expected_obj_q[$];
  serial_t expected_serial_q[$];
  longint unsigned expected_edge_q[$];

  l1c_jet_cand_if cand_bus ();
  l1c_obj_if jets_bus ();

  l1c_jet_sort dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cand  (cand_bus),
      .jets  (jets_bus)
  );

  always #1 clk = ~clk;

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
  end

  // Order objects by ET, then smaller phi, then smaller eta
  function automatic bit goes_before(object_t first, object_t second);
    if (first.et != second.et) begin
      return first.et > second.et;
    end
    if (first.phi != second.phi) begin
      return first.phi < second.phi;
    end
    return first.eta < second.eta;
  endfunction

  function automatic objects_t reference_sort(slots_t slots);
    object_t list[$];
    object_t held;
    objects_t result;
    result = '0;
    for (int slot = 0; slot < JetSlots; slot++) begin
      if (slots[slot].valid && slots[slot].et != '0) begin
        held = '0;
        held.et = slots[slot].et;
        held.phi = slots[slot].phi;
        held.eta = slots[slot].eta;
        held.quality[0] = slots[slot].sat;
        list.push_back(held);
      end
    end
    for (int pass = 0; pass < list.size(); pass++) begin
      for (int index = 0; index + 1 < list.size(); index++) begin
        if (goes_before(list[index+1], list[index])) begin
          held = list[index];
          list[index] = list[index+1];
          list[index+1] = held;
        end
      end
    end
    for (int index = 0; index < ObjectsPerClass && index < list.size(); index++) begin
      result[index] = list[index];
    end
    return result;
  endfunction

  // Draw one crossing of slots with distinct positions
  function automatic slots_t draw_slots(int mode);
    slots_t slots;
    bit used[CorePhi][CoreEta];
    int filled;
    int phi;
    int eta;
    slots = '0;
    for (int slot = 0; slot < JetSlots; slot++) begin
      slots[slot] = jet_cand_t'($urandom());
      slots[slot].valid = 1'b0;
    end
    case (mode)
      0: filled = 0;
      1: filled = 1 + $urandom_range(0, 4);
      default: filled = $urandom_range(0, JetSlots);
    endcase
    for (int slot = 0; slot < filled; slot++) begin
      int index;
      index = $urandom_range(0, JetSlots - 1);
      if (slots[index].valid) begin
        continue;
      end
      do begin
        phi = $urandom_range(0, CorePhi - 1);
        eta = $urandom_range(0, CoreEta - 1);
      end while (used[phi][eta]);
      used[phi][eta] = 1'b1;
      slots[index].valid = 1'b1;
      slots[index].phi = 5'(phi);
      slots[index].eta = 5'(eta);
      slots[index].sat = 1'b0;
      case (mode)
        2: slots[index].et = EtWidth'($urandom_range(1, 3));
        3: slots[index].et = EtWidth'($urandom_range(0, 2));
        default: slots[index].et = EtWidth'($urandom_range(1, EtMax));
      endcase
      if ($urandom_range(0, 15) == 0) begin
        slots[index].et  = EtMax;
        slots[index].sat = 1'b1;
      end
    end
    return slots;
  endfunction

  // Drive one crossing every ten cycles or more
  initial begin
    slots_t slots;
    cand_bus.valid = 1'b0;
    cand_bus.serial = '0;
    cand_bus.crossing = '0;
    cand_bus.cand = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    for (int crossing = 0; crossing < Crossings; crossing++) begin
      slots = draw_slots($urandom_range(0, 4));
      @(posedge clk);
      cand_bus.valid <= 1'b1;
      cand_bus.serial <= serial_t'(crossing);
      cand_bus.crossing <= crossing_t'(crossing);
      cand_bus.cand <= slots;
      expected_obj_q.push_back(reference_sort(slots));
      expected_serial_q.push_back(serial_t'(crossing));
      expected_edge_q.push_back(edge_count + 1 + Latency);
      @(posedge clk);
      cand_bus.valid <= 1'b0;
      cand_bus.cand  <= draw_slots(4);
      repeat (BeatsPerCrossing - 2 + ($urandom_range(
          0, 7
      ) == 0 ? $urandom_range(
          1, 9
      ) : 0)) begin
        @(posedge clk);
      end
    end
    repeat (Latency + 4) @(posedge clk);
    if (expected_obj_q.size() != 0) begin
      $display("tb_l1c_jet_sort: %0d crossings never came out", expected_obj_q.size());
      errors++;
    end
    if (checked != Crossings) begin
      $display("tb_l1c_jet_sort: checked %0d of %0d crossings", checked, Crossings);
      errors++;
    end
    if (errors == 0) begin
      $display("tb_l1c_jet_sort: %0d crossings sorted correctly", checked);
      $display("PASS tb_l1c_jet_sort");
      $finish;
    end else begin
      $display("FAIL tb_l1c_jet_sort: %0d errors", errors);
      $fatal(1);
    end
  end

  // Compare every output pulse with the reference
  always @(negedge clk) begin
    if (rst_n && jets_bus.valid) begin
      if (expected_obj_q.size() == 0) begin
        $display("tb_l1c_jet_sort: output pulse at edge %0d with nothing expected", edge_count);
        errors++;
      end else begin
        objects_t expected_obj;
        serial_t expected_serial;
        longint unsigned expected_edge;
        expected_obj = expected_obj_q.pop_front();
        expected_serial = expected_serial_q.pop_front();
        expected_edge = expected_edge_q.pop_front();
        if (edge_count != expected_edge) begin
          $display("tb_l1c_jet_sort: serial %0d out at edge %0d, expected %0d", expected_serial,
                   edge_count, expected_edge);
          errors++;
        end
        if (jets_bus.serial != expected_serial) begin
          $display("tb_l1c_jet_sort: serial %0d, expected %0d", jets_bus.serial, expected_serial);
          errors++;
        end
        for (int index = 0; index < ObjectsPerClass; index++) begin
          if (jets_bus.obj[index] != expected_obj[index]) begin
            if (errors < 20) begin
              $display("tb_l1c_jet_sort: serial %0d object %0d is %h, expected %h",
                       expected_serial, index, jets_bus.obj[index], expected_obj[index]);
            end
            errors++;
          end
        end
        checked++;
        if (checked % ReportEvery == 0) begin
          $display("tb_l1c_jet_sort: %0d crossings checked, %0d errors", checked, errors);
        end
      end
    end
  end

  // End a hung run
  always @(posedge clk) begin
    if (edge_count > WatchdogEdges) begin
      $display("FAIL tb_l1c_jet_sort: watchdog after %0d edges", edge_count);
      $fatal(1);
    end
  end

endmodule
