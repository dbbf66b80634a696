// Input lane PHY model

class l1c_lane_phy;
  int lane;
  l1c_tower_store store;

  // Timing and faults of the lane
  longint start_edge = 0;
  int skew = 0;
  bit silent = 0;
  longint first_edge = -1;
  longint loss_edge = -1;
  longint return_edge = -1;
  int crossing_offset = 0;
  int flip_bit[longint];
  int stray_control[longint];

  // Counts of what was sent
  int frames_sent = 0;
  int flips_sent = 0;
  int strays_sent = 0;

  // Word of the current edge
  bit valid;
  bit ctrl;
  bit [63:0] data;

  function new(int lane, l1c_tower_store store);
    this.lane  = lane;
    this.store = store;
  endfunction

  function longint header_edge(longint g);
    return start_edge + skew + 10 * g;
  endfunction

  function bit sending(longint e);
    if (silent || e < start_edge + skew) return 0;
    if (first_edge >= 0 && e < first_edge) return 0;
    if (loss_edge >= 0 && e >= loss_edge && (return_edge < 0 || e < return_edge)) return 0;
    return 1;
  endfunction

  // Report the frame whose header is due at edge e
  function void report(longint g, longint e);
    int mask;
    int word;
    int bit_index;
    mask = 0;
    for (int k = 0; k < 10; k++) if (sending(e + k)) mask |= 1 << k;
    if (mask == 0) return;
    word = -1;
    bit_index = -1;
    if (flip_bit.exists(g) && mask[1+flip_bit[g]/64]) begin
      word = 1 + flip_bit[g] / 64;
      bit_index = flip_bit[g] % 64;
    end
    l1c_model_lane_frame(g, lane, e, mask, mask & 1, store.shifted_crossing(g, crossing_offset),
                         word, bit_index);
    frames_sent++;
  endfunction

  // Drive the word of edge e
  function void step(longint e);
    longint t;
    longint g;
    int k;
    valid = 0;
    ctrl = 0;
    data = 64'hA5A5_0000_0000_5A5A ^ 64'(e);
    t = e - start_edge - skew;
    if (t < 0) return;
    g = t / 10;
    k = int'(t % 10);
    if (k == 0) report(g, e);
    if (!sending(e)) return;
    valid = 1;
    data  = store.lane_word(g, lane, k);
    if (k == 0) begin
      ctrl = 1;
      data[27:16] = 12'(store.shifted_crossing(g, crossing_offset));
    end else if (flip_bit.exists(g) && k == 1 + flip_bit[g] / 64) begin
      data[flip_bit[g]%64] = ~data[flip_bit[g]%64];
      flips_sent++;
    end
    if (k != 0 && stray_control.exists(g) && stray_control[g] == k) begin
      ctrl = 1;
      strays_sent++;
      l1c_model_lane_control(e, lane);
    end
  endfunction
endclass
