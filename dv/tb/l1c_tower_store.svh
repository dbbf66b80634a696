// Input crossings drawn by the model

class l1c_tower_store;
  int orbit;
  int first_crossing;
  longint made = 0;

  // The system's orbit from the crossing index change_index on
  int first_orbit;
  longint change_index = -1;
  int changed_orbit;

  function new(int orbit, int first_crossing);
    this.orbit = orbit;
    this.first_orbit = orbit;
    this.first_crossing = first_crossing;
  endfunction

  // Restart the crossing numbers at index g with a new orbit length
  function void change_orbit(longint g, int length);
    change_index  = g;
    changed_orbit = length;
  endfunction

  function int orbit_at(longint g);
    return (change_index >= 0 && g >= change_index) ? changed_orbit : first_orbit;
  endfunction

  function int crossing_of(longint g);
    if (change_index >= 0 && g >= change_index)
      return int'((g - change_index) % longint'(changed_orbit));
    return int'((longint'(first_crossing) + g) % longint'(first_orbit));
  endfunction

  function int shifted_crossing(longint g, int shift);
    longint c;
    c = (longint'(crossing_of(g)) + longint'(shift)) % longint'(orbit_at(g));
    if (c < 0) c += orbit_at(g);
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

  // Healthy raw tower of a chip row and column, ECAL in the low byte
  function bit [15:0] tower(longint g, int row, int column);
    bit [63:0] word;
    word = lane_word(g, l1c_lanes::tower_lane(row, column), row / 3 + 1);
    return word[16*(column%4)+:16];
  endfunction

  // Healthy out-of-time bits of a chip row, ECAL and HCAL of each column
  function bit [63:0] timing_bits(longint g, int row);
    return lane_word(g, l1c_lanes::timing_lane(row), row / 3 + 1);
  endfunction
endclass
