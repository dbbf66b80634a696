// Jet sorter checker

module l1c_jet_sort_checker
  import l1c_pkg::*;
#(
    localparam int unsigned Latency = 8
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          cand_valid_i,
    input serial_t                       cand_serial_i,
    input logic                          jets_valid_i,
    input serial_t                       jets_serial_i,
    input object_t [ObjectsPerClass-1:0] jets_obj_i
);

  logic [Latency-1:0] valid_q;
  serial_t [Latency-1:0] serial_q;
  logic out_of_order;
  logic empty_not_zero;
  int unsigned cycles_since_valid;

  // Delay the input pulse by the sorter latency
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], cand_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    serial_q <= {serial_q[Latency-2:0], cand_serial_i};
  end

  // Check the key order and the empty words
  always_comb begin
    out_of_order   = 1'b0;
    empty_not_zero = 1'b0;
    for (int index = 0; index < ObjectsPerClass; index++) begin
      if (jets_obj_i[index].et == '0 && jets_obj_i[index] != '0) begin
        empty_not_zero = 1'b1;
      end
      if (index > 0 && object_key(jets_obj_i[index-1]) < object_key(jets_obj_i[index])) begin
        out_of_order = 1'b1;
      end
    end
  end

  // Track the output pulse spacing
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycles_since_valid <= BeatsPerCrossing;
    end else if (jets_valid_i) begin
      cycles_since_valid <= 1;
    end else if (cycles_since_valid < BeatsPerCrossing) begin
      cycles_since_valid <= cycles_since_valid + 1;
    end
  end

  sorted_by_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jets_valid_i |-> !out_of_order);

  empty_words_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jets_valid_i |-> !empty_not_zero);

  once_per_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jets_valid_i |-> cycles_since_valid >= BeatsPerCrossing);

  fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jets_valid_i == valid_q[Latency-1]);

  serial_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jets_valid_i |-> jets_serial_i == serial_q[Latency-1]);

  // Flags and ties of the sent jets
  logic [ObjectsPerClass-1:0] sent;
  logic [ObjectsPerClass-1:0] saturated;
  logic [ObjectsPerClass-2:0] tie;

  always_comb begin
    for (int index = 0; index < int'(ObjectsPerClass); index++) begin
      sent[index] = jets_obj_i[index].et != '0;
      saturated[index] = jets_obj_i[index].quality[QualitySaturated];
    end
    for (int index = 0; index + 1 < int'(ObjectsPerClass); index++) begin
      tie[index] = sent[index+1] && jets_obj_i[index].et == jets_obj_i[index+1].et;
    end
  end

  jet_et_tie :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jets_valid_i && |tie);

  jet_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jets_valid_i && |(sent & saturated));

  jet_twelve_sent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jets_valid_i && &sent);

endmodule

bind l1c_jet_sort l1c_jet_sort_checker u_jet_sort_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cand_valid_i(cand.valid),
    .cand_serial_i(cand.serial),
    .jets_valid_i(jets.valid),
    .jets_serial_i(jets.serial),
    .jets_obj_i(jets.obj)
);
