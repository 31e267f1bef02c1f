// Sequencer merge tree

module gz_seq_tree
  import gz_pkg::token_t;
  import gz_pkg::stamp_t;
#(
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES
) (
    input logic   clk,
    input logic   rst_n,
    input stamp_t release_time,
    input stamp_t fresh_time,

    input  logic   [NUM_VENUES-1:0] leaf_valid,
    input  token_t [NUM_VENUES-1:0] leaf_token,
    input  stamp_t [NUM_VENUES-1:0] leaf_tail_key,
    input  stamp_t [NUM_VENUES-1:0] leaf_push_key,
    input  logic   [NUM_VENUES-1:0] leaf_from_tail,
    input  logic   [NUM_VENUES-1:0] leaf_from_push,
    input  logic   [NUM_VENUES-1:0] leaf_wanted,
    input  stamp_t [NUM_VENUES-1:0] leaf_stamp,
    input  logic   [NUM_VENUES-1:0] leaf_keyed_late,
    input  logic   [NUM_VENUES-1:0] leaf_floor_push,
    input  logic   [NUM_VENUES-1:0] leaf_floor_open,
    output logic   [NUM_VENUES-1:0] leaf_pop,

    input  logic   root_pop,
    output logic   root_valid,
    output token_t root_token
);

  // Heap numbering: node n has children 2n and 2n+1, leaf v sits at NUM_VENUES+v
  localparam int LAST = 2 * NUM_VENUES - 1;

  logic [LAST:1] valid;
  token_t [LAST:1] tokens;
  logic [LAST:1] pop;
  // The root lookahead outputs have no parent to read them
  /* verilator lint_off UNUSEDSIGNAL */
  stamp_t [LAST:1] tail_key;
  stamp_t [LAST:1] push_key;
  logic [LAST:1] from_tail;
  logic [LAST:1] from_push;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LAST:2] below;
  stamp_t [NUM_VENUES-1:2] floor_key;
  stamp_t [NUM_VENUES-1:2] floor_next;
  logic [NUM_VENUES-1:2] floor_open;
  logic [NUM_VENUES-1:2] floor_open_next;

  // Bounds that a child gives its parent's floor
  // The first KEYS of them are compared bit by bit. The release and fresh
  // times are later than every key, so they only rank.
  localparam int SOURCES = 5;
  localparam int KEYS = 3;
  localparam int HEAD = 0;
  localparam int TAIL = 1;
  localparam int BOUND = 2;
  localparam int LATE = 3;
  localparam int FRESH = 4;

  // Order two keys in one compare tree, as first before second and equal
  function automatic logic [1:0] stamp_order(input stamp_t first, input stamp_t second);
    stamp_t less;
    stamp_t same;
    less = ~first & second;
    same = ~(first ^ second);
    for (int span = 1; span < $bits(stamp_t); span *= 2) begin
      for (int low = 0; low + span < $bits(stamp_t); low += 2 * span) begin
        less[low] = less[low+span] | (same[low+span] & less[low]);
        same[low] = same[low+span] & same[low];
      end
    end
    return {less[0], same[0]};
  endfunction

  // Attach leaves
  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_leaf
    assign valid[NUM_VENUES+v] = leaf_valid[v];
    assign tokens[NUM_VENUES+v] = leaf_token[v];
    assign tail_key[NUM_VENUES+v] = leaf_tail_key[v];
    assign push_key[NUM_VENUES+v] = leaf_push_key[v];
    assign from_tail[NUM_VENUES+v] = leaf_from_tail[v];
    assign from_push[NUM_VENUES+v] = leaf_from_push[v];
    assign below[NUM_VENUES+v] = leaf_wanted[v];
    assign leaf_pop[v] = pop[NUM_VENUES+v];
  end

  // Build nodes
  // A leaf asks for a place only for the token it pushes in the cycle, which
  // its parent already sees arriving, so a node above leaves never waits for
  // a leaf and reads no floor there.
  for (genvar n = 1; n < NUM_VENUES; n++) begin : g_node
    logic   [1:0] child_below;
    stamp_t [1:0] child_floor_key;
    logic   [1:0] child_floor_open;

    if (n > 1) begin : g_below
      assign below[n] = valid[2*n] || below[2*n] || valid[2*n+1] || below[2*n+1];
    end

    if (2 * n >= NUM_VENUES) begin : g_above_leaves
      assign child_below = '0;
      assign child_floor_key = '0;
      assign child_floor_open = '0;
    end else begin : g_above_nodes
      assign child_below = {below[2*n+1], below[2*n]};
      assign child_floor_key = {floor_key[2*n+1], floor_key[2*n]};
      assign child_floor_open = {floor_open[2*n+1], floor_open[2*n]};
    end

    gz_seq_node u_node (
        .clk(clk),
        .rst_n(rst_n),
        .left_valid(valid[2*n]),
        .left_token(tokens[2*n]),
        .left_tail_key(tail_key[2*n]),
        .left_push_key(push_key[2*n]),
        .left_from_tail(from_tail[2*n]),
        .left_from_push(from_push[2*n]),
        .left_below(child_below[0]),
        .left_floor_key(child_floor_key[0]),
        .left_floor_open(child_floor_open[0]),
        .left_pop(pop[2*n]),
        .right_valid(valid[2*n+1]),
        .right_token(tokens[2*n+1]),
        .right_tail_key(tail_key[2*n+1]),
        .right_push_key(push_key[2*n+1]),
        .right_from_tail(from_tail[2*n+1]),
        .right_from_push(from_push[2*n+1]),
        .right_below(child_below[1]),
        .right_floor_key(child_floor_key[1]),
        .right_floor_open(child_floor_open[1]),
        .right_pop(pop[2*n+1]),
        .out_pop(pop[n]),
        .out_valid(valid[n]),
        .out_token(tokens[n]),
        .out_tail_key(tail_key[n]),
        .out_push_key(push_key[n]),
        .out_from_tail(from_tail[n]),
        .out_from_push(from_push[n])
    );
  end

  // Keep for every node a floor on the keys that can still arrive there
  // Each node floors a cycle late at the older of its children's bounds, which
  // only makes the floor older, so a lone head never passes a token that can
  // still climb to its sibling with an older key. A floor is open when no
  // token that is not yet in sight can carry its key, so that a lone right
  // head of that key, or a lone left head one past it, may pass it.
  for (genvar c = 2; c < NUM_VENUES; c++) begin : g_node_floor
    logic [1:0] stays;
    logic [1:0] stamp_now;
    logic [1:0][SOURCES-1:0] pick;
    stamp_t [1:0][SOURCES-1:0] bound;
    logic [SOURCES-1:0][SOURCES-1:0] right_before;
    logic [SOURCES-1:0][SOURCES-1:0] equal;
    stamp_t [1:0] side_bound;
    logic [1:0] side_open;
    logic right_older;
    logic tie;
    logic left_older;

    // Bound each child by its head that stays for the next cycle
    // A head popped now climbs into this position and is no longer below it,
    // and the tail then moves up in its place. A FIFO head is never later
    // than a conforming token at or below its position, so a staying head
    // bounds its side without a compare against the child's floor. It closes
    // the bound, because it carries that key itself.
    for (genvar side = 0; side < 2; side++) begin : g_side
      localparam int CHILD = 2 * c + side;

      assign stays[side] = valid[CHILD] && (!pop[CHILD] || from_tail[CHILD]);
      assign pick[side][HEAD] = valid[CHILD] && !pop[CHILD];
      assign pick[side][TAIL] = from_tail[CHILD];
      assign bound[side][HEAD] = tokens[CHILD].key;
      assign bound[side][TAIL] = tail_key[CHILD];
      assign bound[side][LATE] = release_time;
      assign bound[side][FRESH] = fresh_time;

      // Bound a leaf by what it releases in this cycle
      // Reading the leaf a cycle late would leave the key of a token that has
      // just climbed, or of an entry just sent to the other tree, in the floor
      // while that token climbs beside it. The leaf's key is split into its
      // sources, so that every compare starts at a register.
      if (CHILD >= NUM_VENUES) begin : g_leaf_bound
        localparam int VENUE = CHILD - NUM_VENUES;

        assign pick[side][BOUND] = !stays[side] && leaf_floor_push[VENUE] && !leaf_keyed_late[VENUE];
        assign pick[side][LATE] = !stays[side] && leaf_floor_push[VENUE] && leaf_keyed_late[VENUE];
        assign pick[side][FRESH] = !stays[side] && !leaf_floor_push[VENUE];
        assign bound[side][BOUND] = leaf_stamp[VENUE];
        assign stamp_now[side] = leaf_stamp[VENUE] == release_time;
        assign side_open[side] = leaf_floor_open[VENUE] && !stays[side];
      end else begin : g_node_bound
        assign pick[side][BOUND] = !stays[side];
        assign pick[side][LATE] = 1'b0;
        assign pick[side][FRESH] = 1'b0;
        assign bound[side][BOUND] = floor_key[CHILD];
        assign stamp_now[side] = 1'b0;
        assign side_open[side] = floor_open[CHILD] && !stays[side];
      end
    end

    // Compare every left bound with every right bound
    // Every compare starts at registers, and the picks, which wait for the
    // pops, only steer the results. Both children never move up from their
    // tails in one cycle, because only one of them is popped, so that pair is
    // left out. While the time input rises, every token's key is older than
    // the release time, which is older than the fresh time, and only a
    // candidate's stamp can equal the release time.
    always_comb begin
      for (int l = 0; l < SOURCES; l++) begin
        for (int r = 0; r < SOURCES; r++) begin
          if (l == TAIL && r == TAIL) begin
            {right_before[l][r], equal[l][r]} = 2'b00;
          end else if (l < KEYS && r < KEYS) begin
            {right_before[l][r], equal[l][r]} = stamp_order(bound[1][r], bound[0][l]);
          end else if (l == BOUND && r == LATE) begin
            {right_before[l][r], equal[l][r]} = {1'b0, stamp_now[0]};
          end else if (l == LATE && r == BOUND) begin
            {right_before[l][r], equal[l][r]} = {!stamp_now[1], stamp_now[1]};
          end else begin
            {right_before[l][r], equal[l][r]} = {l > r, l == r};
          end
        end
      end
    end

    // Select the results of the picked pair
    always_comb begin
      right_older = 1'b0;
      tie = 1'b0;
      for (int l = 0; l < SOURCES; l++) begin
        for (int r = 0; r < SOURCES; r++) begin
          right_older |= pick[0][l] && pick[1][r] && right_before[l][r];
          tie |= pick[0][l] && pick[1][r] && equal[l][r];
        end
      end
    end

    assign left_older = !right_older && !tie;

    // Floor at the older side's bound
    // Each side's bound is selected while the compares settle, so that only
    // a two-way select waits for their result.
    always_comb begin
      side_bound = '0;
      for (int side = 0; side < 2; side++) begin
        for (int s = 0; s < SOURCES; s++) begin
          side_bound[side] |= bound[side][s] & {$bits(stamp_t) {pick[side][s]}};
        end
      end
    end

    assign floor_next[c] = right_older ? side_bound[1] : side_bound[0];
    assign floor_open_next[c] = right_older ? side_open[1] :
        left_older ? side_open[0] : (side_open[0] && side_open[1]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_key  <= '0;
      floor_open <= '0;
    end else begin
      floor_key  <= floor_next;
      floor_open <= floor_open_next;
    end
  end

  assign pop[1] = root_pop;
  assign root_valid = valid[1];
  assign root_token = tokens[1];

endmodule
