// Merge sorter definitions

package l1c_merge_pkg;
  import l1c_pkg::*;

  // Key a candidate for the descending sort, which leaves out its flags and isolation sum
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sort_key_t cand_key(cluster_cand_t cand);
    sort_key_t key;
    key.valid   = cand.valid;
    key.et      = cand.et;
    key.phi_inv = ~cand.phi;
    key.eta_inv = ~cand.eta;
    return key;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
