// Input crossings drawn by the model

class l1c_tower_store;
  int orbit;
  int first_crossing;
  longint made = 0;

  function new(int orbit, int first_crossing);
    this.orbit = orbit;
    this.first_crossing = first_crossing;
  endfunction

  function int crossing_of(longint g);
    return int'((longint'(first_crossing) + g) % longint'(orbit));
  endfunction

  function int shifted_crossing(longint g, int shift);
    longint c;
    c = (longint'(crossing_of(g)) + longint'(shift)) % longint'(orbit);
    if (c < 0) c += orbit;
    return int'(c);
  endfunction

  // Draw every crossing up to index g
  function void make(longint g);
    while (made <= g) begin
      l1c_model_make_crossing(made, crossing_of(made));
      made++;
    end
  endfunction

  // Healthy lane word k of crossing index g
  function bit [63:0] lane_word(longint g, int lane, int k);
    if (g < 0) return '0;
    make(g);
    return 64'(l1c_model_lane_word(g, lane, k));
  endfunction
endclass
