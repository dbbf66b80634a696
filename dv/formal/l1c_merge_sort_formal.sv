// Merge sorter proof harness

module l1c_merge_sort_formal
  import l1c_pkg::*;
#(
    parameter int unsigned Slots = 3,
    parameter int unsigned Kept  = 2
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  tag_t                                           tag_i,
    input  logic          [ IsoThrWidth-1:0]               iso_thr_i,
    input  cluster_cand_t [ClusterSlots-1:0]               cand_i,
    input  logic                                           rho_valid_i,
    input  serial_t                                        rho_serial_i,
    input  logic          [     Columns-1:0][RhoWidth-1:0] rho_i,
    output logic                                           objects_valid_o
);

  l1c_cluster_if cand ();
  l1c_rho_if rho ();
  l1c_obj_if objects ();

  assign cand.tag = tag_i;
  assign cand.iso_thr = iso_thr_i;
  assign cand.cand = cand_i;
  assign rho.valid = rho_valid_i;
  assign rho.serial = rho_serial_i;
  assign rho.rho = rho_i;
  assign objects_valid_o = objects.valid;

  l1c_merge_sort #(
      .Slots(Slots),
      .Kept (Kept)
  ) u_merge_sort (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cand   (cand),
      .rho    (rho),
      .objects(objects)
  );

  // Start in reset
  l1c_formal_reset u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // Narrow the candidate fields to two bits each to keep the rank arithmetic small
  logic narrow;

  always_comb begin
    narrow = 1'b1;
    for (int slot = 0; slot < Slots; slot++) begin
      if (cand_i[slot].et[EtWidth-1:2] != '0 || cand_i[slot].phi[4:2] != '0 ||
          cand_i[slot].eta[4:2] != '0 || cand_i[slot].iso_raw[IsoRawWidth-1:2] != '0) begin
        narrow = 1'b0;
      end
    end
  end

  candidates_narrow :
  assume property (@(posedge clk_i) narrow);

endmodule
