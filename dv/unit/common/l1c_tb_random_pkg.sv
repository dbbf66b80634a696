// Testbench random streams

package l1c_tb_random_pkg;

  // Step a stream with SplitMix64
  function automatic int unsigned next_random(inout longint unsigned state);
    longint unsigned mixed;
    state += 64'h9e37_79b9_7f4a_7c15;
    mixed = state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
    mixed = mixed ^ (mixed >> 31);
    return mixed[63:32];
  endfunction

  // Draw between two bounds given in either order, as $urandom_range does
  function automatic int unsigned random_range(
      inout longint unsigned state, input int unsigned bound, input int unsigned other = 0);
    int unsigned low;
    int unsigned high;
    low  = bound < other ? bound : other;
    high = bound < other ? other : bound;
    return low + next_random(state) % (high - low + 1);
  endfunction

endpackage
