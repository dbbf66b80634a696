// Control unit testbench definitions

package tb_ctrl_pkg;

  // Registers answered by the stub units
  localparam int StubEntries = 20;
  localparam logic [15:0] StubAddr[StubEntries] = '{
      16'h001C,
      16'h0020,
      16'h0130,
      16'h0028,
      16'h002C,
      16'h0030,
      16'h0068,
      16'h0064,
      16'h1000,
      16'h116C,
      16'h15FC,
      16'h0800,
      16'h0804,
      16'h0808,
      16'h080C,
      16'h0810,
      16'h02AC,
      16'h1030,
      16'h1034,
      16'h1038
  };
  localparam logic [31:0] StubReset[StubEntries] = '{
      32'h0,
      32'h0100_0304,
      32'h42,
      32'd128,
      32'h25,
      32'h1820,
      32'h123,
      32'h77,
      32'd10,
      32'd256,
      32'h00C0_8040,
      32'h0,
      32'h0,
      32'h0021_0004,
      32'h0,
      32'h5EED_DA7A,
      32'h9,
      32'h0,
      32'h0,
      32'h0000_FFFF
  };
  localparam logic [StubEntries-1:0] StubCounter = 20'b0001_0000_0000_1100_0100;
  localparam logic [StubEntries-1:0] StubBanked = 20'b1110_0000_0111_0000_0000;
  localparam logic [StubEntries-1:0] OwnLink = 20'b0001_0000_0000_0000_0111;
  localparam logic [StubEntries-1:0] OwnReadout = 20'b0000_0000_0000_1111_1000;
  localparam logic [StubEntries-1:0] OwnJet = 20'b0000_0000_0111_0000_0000;
  localparam logic [StubEntries-1:0] OwnSpy = 20'b0000_1111_1000_0000_0000;
  localparam logic [StubEntries-1:0] OwnTowerCal = 20'b1110_0000_0000_0000_0000;

  // Lane counter block, one 16-byte group per input lane
  localparam int LaneCountersEnd = 'h100 + 16 * 27;

  // Access classes of the register map
  typedef enum int {
    ClsUnmapped,
    ClsRw,
    ClsRo,
    ClsCounter,
    ClsBanked,
    ClsMirror
  } cls_e;

  typedef struct {
    cls_e        cls;
    bit          ctrl_owned;
    bit          run_locked;
    bit          window;
    bit          orbit;
    bit          spy_addr;
    bit          spy_data;
    logic [15:0] target;
  } addr_info_t;

  function automatic bit in_banked(int unsigned a);
    return (a >= 'h1000 && a <= 'h1038) || (a >= 'h1100 && a < 'h1100 + 4 * 28) ||
        (a >= 'h1200 && a < 'h1200 + 16 * 32) || (a >= 'h1400 && a < 'h1400 + 16 * 32);
  endfunction

  // Classify an address from the register map table
  function automatic addr_info_t classify(logic [15:0] address);
    addr_info_t  info;
    int unsigned a;
    a = {address[15:2], 2'b00};
    info.cls = ClsUnmapped;
    info.ctrl_owned = 0;
    info.run_locked = 0;
    info.window = 0;
    info.orbit = 0;
    info.spy_addr = 0;
    info.spy_data = 0;
    info.target = 16'(a);
    case (a)
      'h00, 'h04, 'h0C, 'h40, 'h44, 'h48: begin
        info.cls = ClsRo;
        info.ctrl_owned = 1;
      end
      'h4C, 'h50: info.cls = ClsRo;
      'h08, 'h18, 'h24: begin
        info.cls = ClsRw;
        info.ctrl_owned = 1;
      end
      'h10, 'h14: begin
        info.cls = ClsRw;
        info.ctrl_owned = 1;
        info.run_locked = 1;
        info.orbit = a == 'h14;
      end
      'h1C, 'h20: info.cls = ClsRw;
      'h28, 'h2C, 'h30: begin
        info.cls = ClsRw;
        info.run_locked = 1;
        info.window = a == 'h2C;
      end
      'h64, 'h68, 'h80: info.cls = ClsCounter;
      'h60, 'h6C, 'h70, 'h74, 'h78, 'h7C: begin
        info.cls = ClsCounter;
        info.ctrl_owned = 1;
      end
      'h800, 'h804, 'h80C: begin
        info.cls = ClsRw;
        info.spy_addr = a == 'h80C;
      end
      'h808, 'h810: begin
        info.cls = ClsRo;
        info.spy_data = a == 'h810;
      end
      'h900, 'h904, 'h908, 'h90C: begin
        info.cls = ClsRw;
        info.ctrl_owned = 1;
      end
      'h910, 'h920, 'h924, 'h928, 'h92C, 'h930, 'h934, 'h938, 'h93C, 'h940: begin
        info.cls = ClsRo;
        info.ctrl_owned = 1;
      end
      default: ;
    endcase
    if (a >= 'h100 && a < LaneCountersEnd) info.cls = ClsCounter;
    if (in_banked(a)) info.cls = ClsBanked;
    if (a >= 'h3000 && in_banked(a - 'h2000)) begin
      info.cls = ClsMirror;
      info.target = 16'(a - 'h2000);
    end
    return info;
  endfunction

  // Encode a command from the bit table of the specification
  function automatic logic [7:0] fc_encode(logic [3:0] command);
    logic [7:0] word;
    logic d0, d1, d2, d3;
    {d3, d2, d1, d0} = command;
    word[0] = d0 ^ d1 ^ d3;
    word[1] = d0 ^ d2 ^ d3;
    word[2] = d0;
    word[3] = d1 ^ d2 ^ d3;
    word[4] = d1;
    word[5] = d2;
    word[6] = d3;
    word[7] = ^word[6:0];
    return word;
  endfunction

  // Decode by the nearest codeword: 0 clean, 1 single, 2 double
  function automatic int fc_nearest(logic [7:0] word, output logic [3:0] command);
    command = '0;
    for (int candidate = 0; candidate < 16; candidate++) begin
      if ($countones(word ^ fc_encode(4'(candidate))) <= 1) begin
        command = 4'(candidate);
        return $countones(word ^ fc_encode(4'(candidate)));
      end
    end
    return 2;
  endfunction

endpackage
