// Sequencer merge node checker

module gz_seq_node_chk
  import gz_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   left_valid,
    input token_t left_token,
    input logic   left_below,
    input stamp_t left_floor_key,
    input logic   left_floor_open,
    input logic   left_pop,
    input logic   left_from_tail,
    input logic   right_valid,
    input token_t right_token,
    input logic   right_below,
    input stamp_t right_floor_key,
    input logic   right_floor_open,
    input logic   right_pop,
    input logic   right_from_tail,
    input logic   right_older,
    input logic   take_left,
    input logic   take_right,
    input logic   right_chosen
);

  logic left_pending;
  logic right_pending;
  logic heads_right_older;
  stamp_t left_floor_q;
  logic   left_open_q;
  stamp_t right_floor_q;
  logic   right_open_q;
  logic left_before_floor;
  logic right_before_floor;
  logic left_wins;
  logic right_wins;
  logic lone_pass;

  // Register what climbs below each child, as the pop rule reads it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_pending  <= 1'b0;
      right_pending <= 1'b0;
    end else begin
      left_pending  <= left_below;
      right_pending <= right_below;
    end
    left_floor_q  <= left_floor_key;
    left_open_q   <= left_floor_open;
    right_floor_q <= right_floor_key;
    right_open_q  <= right_floor_open;
  end

  // Decide from the current heads alone
  assign heads_right_older = stamp_before(right_token.key, left_token.key);
  assign left_before_floor = !stamp_before(right_floor_q, left_token.key) ||
      (right_open_q && left_token.key == right_floor_q + 1'b1);
  assign right_before_floor = left_open_q ? !stamp_before(left_floor_q, right_token.key) :
      stamp_before(right_token.key, left_floor_q);
  assign left_wins = left_valid &&
      (right_valid ? !heads_right_older : (!right_pending || left_before_floor));
  assign right_wins = right_valid &&
      (left_valid ? heads_right_older : (!left_pending || right_before_floor));

  // Flag a lone-head pass for the cover points
  // The node has no flag for it. The pass is a pop of the only valid child
  // while the other child is pending, which the floor compare allows.
  assign lone_pass = (left_pop && !right_valid && right_pending)
      || (right_pop && !left_valid && left_pending);

  // Registered decisions equal the decisions on the current heads
  a_right_older :
  assert property (@(posedge clk) disable iff (!rst_n) left_valid && right_valid |->
      right_older == heads_right_older)
  else $error("merge node compare does not match its heads");

  a_take_left :
  assert property (@(posedge clk) disable iff (!rst_n) take_left == left_wins)
  else $error("merge node left decision does not match its heads");

  a_take_right :
  assert property (@(posedge clk) disable iff (!rst_n) take_right == right_wins)
  else $error("merge node right decision does not match its heads");

  a_right_chosen :
  assert property (@(posedge clk) disable iff (!rst_n) right_chosen ==
      (right_valid && (!left_valid || heads_right_older)))
  else $error("merge node steers the wrong head");

  // One pop a cycle
  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(left_pop && right_pop))
  else $error("merge node popped both children");

  a_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) !(left_from_tail && right_from_tail))
  else $error("both children of a merge node advanced from their tails");

endmodule

bind gz_seq_node gz_seq_node_chk u_node_chk (
    .clk(clk),
    .rst_n(rst_n),
    .left_valid(left_valid),
    .left_token(left_token),
    .left_below(left_below),
    .left_floor_key(left_floor_key),
    .left_floor_open(left_floor_open),
    .left_pop(left_pop),
    .left_from_tail(left_from_tail),
    .right_valid(right_valid),
    .right_token(right_token),
    .right_below(right_below),
    .right_floor_key(right_floor_key),
    .right_floor_open(right_floor_open),
    .right_pop(right_pop),
    .right_from_tail(right_from_tail),
    .right_older(right_older),
    .take_left(take_left),
    .take_right(take_right),
    .right_chosen(right_chosen)
);
