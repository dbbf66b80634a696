// Lane words as read by the deskew, one beat of every lane a cycle

interface l1c_spy_if;
  import l1c_pkg::*;

  tag_t tag;
  logic [InputLanes-1:0][LaneWordWidth-1:0] word;

  modport source(output tag, output word);
  modport spy(input tag, input word);
endinterface
