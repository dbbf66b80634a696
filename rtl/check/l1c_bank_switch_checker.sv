// Bank switch checker

module l1c_bank_switch_checker
  import l1c_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic      switch_request_i,
    input logic      tag_valid_i,
    input beat_t     tag_beat_i,
    input crossing_t tag_crossing_i,
    input logic      tag_bank_i
);

  logic header;
  logic requested_q;
  logic bank_seen_q;
  logic last_bank_q;
  logic flipped;

  // A crossing starts in the read stage one cycle after it is chosen
  assign header = tag_valid_i && tag_beat_i == '0;
  assign flipped = bank_seen_q && tag_bank_i != last_bank_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      requested_q <= 1'b0;
      bank_seen_q <= 1'b0;
      last_bank_q <= 1'b0;
    end else begin
      requested_q <= switch_request_i;
      if (header) begin
        bank_seen_q <= 1'b1;
        last_bank_q <= tag_bank_i;
      end
    end
  end

`ifdef FORMAL

  // Proof forms, one expression each
  bank_flips_at_crossing_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(header && flipped) || (tag_crossing_i == '0 && requested_q));

  request_taken_at_crossing_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(header && bank_seen_q && tag_crossing_i == '0 && requested_q) || flipped);

  bank_held_in_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tag_valid_i && !header && bank_seen_q) || !flipped);

`else

  // Simulation forms
  bank_flips_at_crossing_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header && flipped |-> tag_crossing_i == '0 && requested_q)
  else $error("bank flipped at crossing %0d", tag_crossing_i);

  request_taken_at_crossing_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header && bank_seen_q && tag_crossing_i == '0 && requested_q |-> flipped)
  else $error("requested bank switch missed crossing zero");

  bank_held_in_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_valid_i && !header && bank_seen_q |-> !flipped)
  else $error("bank changed inside crossing %0d", tag_crossing_i);

`endif

endmodule

bind l1c_deskew l1c_bank_switch_checker u_bank_switch_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .switch_request_i(switch_request_i),
    .tag_valid_i     (tag_o.valid),
    .tag_beat_i      (tag_o.beat),
    .tag_crossing_i  (tag_o.crossing),
    .tag_bank_i      (tag_o.bank)
);
