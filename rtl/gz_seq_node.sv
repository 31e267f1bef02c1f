// Sequencer merge node

module gz_seq_node
  import gz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic   left_valid,
    input  token_t left_token,
    input  stamp_t left_tail_key,
    input  stamp_t left_push_key,
    input  logic   left_from_tail,
    input  logic   left_from_push,
    input  logic   left_below,
    input  stamp_t left_floor_key,
    input  logic   left_floor_open,
    output logic   left_pop,

    input  logic   right_valid,
    input  token_t right_token,
    input  stamp_t right_tail_key,
    input  stamp_t right_push_key,
    input  logic   right_from_tail,
    input  logic   right_from_push,
    input  logic   right_below,
    input  stamp_t right_floor_key,
    input  logic   right_floor_open,
    output logic   right_pop,

    input  logic   out_pop,
    output logic   out_valid,
    output token_t out_token,
    output stamp_t out_tail_key,
    output stamp_t out_push_key,
    output logic   out_from_tail,
    output logic   out_from_push
);

  // Values a child head can take in the next cycle
  localparam int SOURCES = 3;
  localparam int HEAD = 0;
  localparam int TAIL = 1;
  localparam int PUSH = 2;

  logic room;
  logic push;
  token_t push_token;
  // Only the key of the tail token leaves the node
  /* verilator lint_off UNUSEDSIGNAL */
  token_t tail_token;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decisions for the current heads, registered a cycle ahead
  logic right_older;
  logic take_left;
  logic take_right;
  logic right_chosen;

  stamp_t [SOURCES-1:0] left_key;
  stamp_t [SOURCES-1:0] right_key;
  logic [SOURCES-1:0] left_source;
  logic [SOURCES-1:0] right_source;
  logic [SOURCES-1:0][SOURCES-1:0] right_older_pair;
  logic [SOURCES-1:0] left_before_floor;
  logic [SOURCES-1:0] right_before_floor;
  logic left_valid_next;
  logic right_valid_next;
  logic right_older_next;
  logic left_before_next;
  logic right_before_next;
  logic take_left_next;
  logic take_right_next;
  logic right_chosen_next;

  // Pop the chosen child while the output has room
  assign left_pop = room && take_left;
  assign right_pop = room && take_right;
  assign push = left_pop || right_pop;

  // Steer the older head into the output
  assign push_token = right_chosen ? right_token : left_token;
  assign out_push_key = push_token.key;
  assign out_tail_key = tail_token.key;

  // List the next-head candidates of each child
  assign left_key[HEAD] = left_token.key;
  assign left_key[TAIL] = left_tail_key;
  assign left_key[PUSH] = left_push_key;
  assign right_key[HEAD] = right_token.key;
  assign right_key[TAIL] = right_tail_key;
  assign right_key[PUSH] = right_push_key;

  assign left_source[HEAD] = !left_from_tail && !left_from_push;
  assign left_source[TAIL] = left_from_tail;
  assign left_source[PUSH] = left_from_push;
  assign right_source[HEAD] = !right_from_tail && !right_from_push;
  assign right_source[TAIL] = right_from_tail;
  assign right_source[PUSH] = right_from_push;

  // Track the child heads into the next cycle
  assign left_valid_next = left_from_tail || left_from_push || (left_valid && !left_pop);
  assign right_valid_next = right_from_tail || right_from_push || (right_valid && !right_pop);

  // Compare candidate pairs
  // Two held heads keep their registered result. Both children never advance
  // from their tails in one cycle, because only one of them is popped.
  always_comb begin
    for (int l = 0; l < SOURCES; l++) begin
      for (int r = 0; r < SOURCES; r++) begin
        if (l == HEAD && r == HEAD) begin
          right_older_pair[l][r] = right_older;
        end else if (l == TAIL && r == TAIL) begin
          right_older_pair[l][r] = 1'b0;
        end else begin
          right_older_pair[l][r] = stamp_before(right_key[r], left_key[l]);
        end
      end
    end
  end

  // Tell whether a key is exactly one past another, without a carry chain
  // The bits in which the two differ must run from bit 0 up to the one that
  // the later key sets, and the later key is zero below that bit.
  function automatic logic key_follows(input stamp_t later, input stamp_t earlier);
    stamp_t differ;
    stamp_t above;
    stamp_t fits;
    differ = later ^ earlier;
    above  = differ >> 1;
    fits   = (differ & (later ^ above)) | ~(differ | above);
    return differ[0] && &fits;
  endfunction

  // Compare candidates with the sibling floor
  // The floor bounds every key that can reach the sibling from this cycle on,
  // so it also bounds those that arrive after the registered decision acts,
  // and past an open floor those keys are later than the floor. Ties go left,
  // so a left key may pass a right floor it equals, or one past it when the
  // floor is open, and a right key may pass an open left floor it equals. The
  // one-past compare is an equality to keep an adder off the floor path.
  for (genvar s = 0; s < SOURCES; s++) begin : g_floor
    logic left_one_past;
    assign left_one_past = right_floor_open && key_follows(left_key[s], right_floor_key);
    assign left_before_floor[s] = !stamp_before(right_floor_key, left_key[s]) || left_one_past;
    assign right_before_floor[s] = left_floor_open ? !stamp_before(
        left_floor_key, right_key[s]
    ) : stamp_before(
        right_key[s], left_floor_key
    );
  end

  // Select the results for the next heads
  always_comb begin
    right_older_next = 1'b0;
    for (int l = 0; l < SOURCES; l++) begin
      for (int r = 0; r < SOURCES; r++) begin
        right_older_next |= left_source[l] && right_source[r] && right_older_pair[l][r];
      end
    end
  end

  assign left_before_next = |(left_source & left_before_floor);
  assign right_before_next = |(right_source & right_before_floor);

  // Pick the older head, ties to the left
  // A lone head moves when the empty side has nothing climbing, or when
  // nothing that can still climb there is older. What climbs is sampled a
  // cycle before the move.
  assign take_left_next = left_valid_next &&
      (right_valid_next ? !right_older_next : (!right_below || left_before_next));
  assign take_right_next = right_valid_next &&
      (left_valid_next ? right_older_next : (!left_below || right_before_next));

  // Steer the push data without the room and pending terms
  assign right_chosen_next = right_valid_next && (!left_valid_next || right_older_next);

  // Register the decisions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      right_older <= 1'b0;
      take_left <= 1'b0;
      take_right <= 1'b0;
      right_chosen <= 1'b0;
    end else begin
      right_older <= right_older_next;
      take_left <= take_left_next;
      take_right <= take_right_next;
      right_chosen <= right_chosen_next;
    end
  end

  gz_seq_fifo u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_token(push_token),
      .room(room),
      .pop(out_pop),
      .head_valid(out_valid),
      .head_token(out_token),
      .tail_token(tail_token),
      .head_from_tail(out_from_tail),
      .head_from_push(out_from_push)
  );

endmodule
