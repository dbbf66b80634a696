// e/γ or τ candidates of one beat, from clustering to the merge sorter

interface l1c_cluster_if;
  import l1c_pkg::*;

  tag_t tag;
  logic [IsoThrWidth-1:0] iso_thr;
  cluster_cand_t [ClusterSlots-1:0] cand;

  modport source(output tag, output iso_thr, output cand);
  modport sort(input tag, input iso_thr, input cand);
endinterface
