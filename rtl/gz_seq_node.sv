// Sequencer merge node

module gz_seq_node
  import gz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic   left_valid,
    input  token_t left_token,
    input  logic   left_pending,
    input  stamp_t left_clear_time,
    output logic   left_pop,

    input  logic   right_valid,
    input  token_t right_token,
    input  logic   right_pending,
    input  stamp_t right_clear_time,
    output logic   right_pop,

    input  logic   out_pop,
    output logic   out_valid,
    output token_t out_token
);

  logic room;
  logic right_older;
  logic right_chosen;
  logic take_left;
  logic take_right;
  logic left_before_right_pending;
  logic right_before_left_pending;

  // Pick the older head, ties to the left
  assign right_older = stamp_before(right_token.key, left_token.key);

  // A lone head moves when the empty side has nothing climbing, or when
  // everything climbing there was released after that side was last empty and
  // so carries a later key.
  assign left_before_right_pending = stamp_before(left_token.key, right_clear_time);
  assign right_before_left_pending = stamp_before(right_token.key, left_clear_time);

  assign take_left = left_valid &&
      (right_valid ? !right_older : (!right_pending || left_before_right_pending));
  assign take_right = right_valid &&
      (left_valid ? right_older : (!left_pending || right_before_left_pending));

  assign left_pop = room && take_left;
  assign right_pop = room && take_right;

  // Steer the push data without the room and pending terms
  assign right_chosen = right_valid && (!left_valid || right_older);

  gz_seq_fifo u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(left_pop || right_pop),
      .push_token(right_chosen ? right_token : left_token),
      .room(room),
      .pop(out_pop),
      .head_valid(out_valid),
      .head_token(out_token)
  );

endmodule
