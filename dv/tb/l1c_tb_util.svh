// Testbench helpers

// Seeded random source, xorshift64*
class l1c_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    void'(next());
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // Draw an integer in 0 to n - 1
  function int unsigned below(int unsigned n);
    if (n == 0) return 0;
    return int'((next() >> 16) % longint'(n));
  endfunction

  function bit percent(int unsigned p);
    return below(100) < p;
  endfunction

  // Draw a uniform value in (0, 1]
  function real uniform();
    return (real'(next() >> 11) + 1.0) / 9007199254740992.0;
  endfunction
endclass

// CRC-32/BZIP2, most significant byte of each word first
class l1c_crc;
  static bit [31:0] table_q[256];
  static bit ready;

  static function void build();
    bit [31:0] c;
    for (int i = 0; i < 256; i++) begin
      c = 32'(i) << 24;
      for (int b = 0; b < 8; b++) c = c[31] ? ((c << 1) ^ 32'h04C1_1DB7) : (c << 1);
      table_q[i] = c;
    end
    ready = 1;
  endfunction

  static function bit [31:0] add_byte(bit [31:0] crc, bit [7:0] data);
    return (crc << 8) ^ table_q[crc[31:24]^data];
  endfunction

  static function bit [31:0] add_word(bit [31:0] crc, bit [63:0] word);
    for (int b = 7; b >= 0; b--) crc = add_byte(crc, word[8*b+:8]);
    return crc;
  endfunction

  // Compute the CRC of nine payload words
  static function bit [31:0] frame(const ref bit [63:0] words[10]);
    bit [31:0] crc;
    if (!ready) build();
    crc = 32'hFFFF_FFFF;
    for (int k = 1; k <= 9; k++) crc = add_word(crc, words[k]);
    return ~crc;
  endfunction

  static function bit [31:0] text(string s);
    bit [31:0] crc;
    if (!ready) build();
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < s.len(); i++) crc = add_byte(crc, s[i]);
    return ~crc;
  endfunction
endclass

// Extended Hamming (8,4) fast-command code
class l1c_fc_code;
  // Encode command bits {counter_reset, resync, l1a, bc0}
  static function bit [7:0] encode(bit [3:0] cmd);
    bit [7:0] w;
    bit d0, d1, d2, d3;
    {d3, d2, d1, d0} = cmd;
    w[0] = d0 ^ d1 ^ d3;
    w[1] = d0 ^ d2 ^ d3;
    w[2] = d0;
    w[3] = d1 ^ d2 ^ d3;
    w[4] = d1;
    w[5] = d2;
    w[6] = d3;
    w[7] = ^w[6:0];
    return w;
  endfunction

  // Decode a word; kind is 0 clean, 1 corrected, 2 double error
  static function void decode(bit [7:0] w, output bit [3:0] cmd, output int kind);
    bit [2:0] syndrome;
    bit parity;
    syndrome[0] = w[0] ^ w[2] ^ w[4] ^ w[6];
    syndrome[1] = w[1] ^ w[2] ^ w[5] ^ w[6];
    syndrome[2] = w[3] ^ w[4] ^ w[5] ^ w[6];
    parity = ^w;
    kind = 0;
    if (parity) begin
      kind = 1;
      if (syndrome != 0) w[syndrome-1] = ~w[syndrome-1];
    end else if (syndrome != 0) begin
      kind = 2;
    end
    cmd = {w[6], w[5], w[4], w[2]};
  endfunction
endclass

// Calibration table words of the identity calibration, repeated over every column
localparam bit [31:0] IdentityTable[4] = '{32'h8080_8080, 32'h2000_0000, 32'h6000_4000, 32'h00C0_8040};

// Lane numbering of the timing lanes and their place in the link quality word
class l1c_lanes;
  localparam int Towers = 24;
  localparam int All = 27;

  // Timing lane bits that every LANE_MASK write of the testbench carries
  static int unsigned timing_masked = 32'h0700_0000;

  static function int lane_mask(int unsigned towers);
    return int'((towers & 32'h00FF_FFFF) | timing_masked);
  endfunction

  // Tower lane and out-of-time lane that carry a chip row and column
  static function int tower_lane(int row, int column);
    return (row % 3) * 8 + column / 4;
  endfunction

  static function int timing_lane(int row);
    return Towers + row % 3;
  endfunction

  static function int missing_bit(int lane);
    return lane < Towers ? 2 * lane : 51 + 2 * (lane - Towers);
  endfunction

  static function int crc_bit(int lane);
    return missing_bit(lane) + 1;
  endfunction

  // Payload word 9 of the lanes of row 26, which does not exist
  static function bit row26(int lane, int beat);
    return beat == 9 && ((lane >= 16 && lane < Towers) || lane == All - 1);
  endfunction
endclass
