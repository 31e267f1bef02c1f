// Sequencer merge tree

module gz_seq_tree
  import gz_pkg::token_t;
  import gz_pkg::stamp_t;
#(
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES
) (
    input logic   clk,
    input logic   rst_n,
    input stamp_t fresh_time,

    input  logic   [NUM_VENUES-1:0] leaf_valid,
    input  token_t [NUM_VENUES-1:0] leaf_token,
    input  stamp_t [NUM_VENUES-1:0] leaf_tail_key,
    input  stamp_t [NUM_VENUES-1:0] leaf_push_key,
    input  logic   [NUM_VENUES-1:0] leaf_from_tail,
    input  logic   [NUM_VENUES-1:0] leaf_from_push,
    input  logic   [NUM_VENUES-1:0] leaf_wanted,
    input  logic   [NUM_VENUES-1:0] leaf_floor_fresh,
    input  logic   [NUM_VENUES-1:0] leaf_floor_open,
    output logic   [NUM_VENUES-1:0] leaf_pop,

    input  logic   root_pop,
    output logic   root_valid,
    output token_t root_token
);

  // Heap numbering: node n has children 2n and 2n+1, leaf v sits at NUM_VENUES+v
  localparam int LAST = 2 * NUM_VENUES - 1;

  logic   [LAST:1] valid;
  token_t [LAST:1] tokens;
  logic   [LAST:1] pop;
  // The root lookahead outputs have no parent to read them
  /* verilator lint_off UNUSEDSIGNAL */
  stamp_t [LAST:1] tail_key;
  stamp_t [LAST:1] push_key;
  logic   [LAST:1] from_tail;
  logic   [LAST:1] from_push;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [LAST:2] below;
  stamp_t [LAST:2] floor_key;
  stamp_t [LAST:2] floor_next;
  logic   [LAST:2] floor_open;
  logic   [LAST:2] floor_open_next;

  // Bounds that a child gives its parent's floor
  localparam int SOURCES = 3;
  localparam int HEAD = 0;
  localparam int TAIL = 1;
  localparam int FLOOR = 2;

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
  for (genvar n = 1; n < NUM_VENUES; n++) begin : g_node
    if (n > 1) begin : g_below
      assign below[n] = valid[2*n] || below[2*n] || valid[2*n+1] || below[2*n+1];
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
        .left_below(below[2*n]),
        .left_floor_key(floor_key[2*n]),
        .left_floor_open(floor_open[2*n]),
        .left_pop(pop[2*n]),
        .right_valid(valid[2*n+1]),
        .right_token(tokens[2*n+1]),
        .right_tail_key(tail_key[2*n+1]),
        .right_push_key(push_key[2*n+1]),
        .right_from_tail(from_tail[2*n+1]),
        .right_from_push(from_push[2*n+1]),
        .right_below(below[2*n+1]),
        .right_floor_key(floor_key[2*n+1]),
        .right_floor_open(floor_open[2*n+1]),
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

  // Keep for every position a floor on the keys that can still arrive there
  // A leaf floors at its candidate's key, or at the fresh time when its next
  // token can only come from an entry that is not yet releasable. Each node
  // floors a cycle late at the older of its children's bounds, which only
  // makes the floor older, so a lone head never passes a token that can still
  // climb to its sibling with an older key.
  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_leaf_floor
    assign floor_next[NUM_VENUES+v] = leaf_floor_fresh[v] ? fresh_time : leaf_push_key[v];
    assign floor_open_next[NUM_VENUES+v] = leaf_floor_open[v];
  end

  // Mark a floor as open when no token that is not yet in sight can carry its
  // key, so that a lone right head of that key, or a lone left head one past
  // it, may pass it
  // A fresh-time floor is open, because an entry of that stamp would have been
  // released in the next cycle and would now be arriving beside the lone head.
  // So is the key of a candidate released in that cycle, which every later
  // token of its leaf exceeds. A held candidate keeps its floor closed.
  for (genvar c = 2; c < NUM_VENUES; c++) begin : g_node_floor
    logic [1:0] stays;
    logic [1:0][SOURCES-1:0] pick;
    stamp_t [1:0][SOURCES-1:0] bound;
    logic [SOURCES-1:0][SOURCES-1:0] right_before;
    logic [SOURCES-1:0][SOURCES-1:0] equal;
    logic [1:0][SOURCES-1:0] take;
    logic [1:0] side_open;
    logic right_older;
    logic tie;
    logic left_older;
    stamp_t floor_pick;

    // Bound each child by its head that stays for the next cycle
    // A head popped now climbs into this position and is no longer below it,
    // and the tail then moves up in its place. A FIFO head is never later
    // than a conforming token at or below its position, so a staying head
    // bounds its side without a compare against the child's floor. It closes
    // the bound, because it carries that key itself.
    for (genvar side = 0; side < 2; side++) begin : g_side
      assign stays[side] = valid[2*c+side] && (!pop[2*c+side] || from_tail[2*c+side]);
      assign pick[side][HEAD] = valid[2*c+side] && !pop[2*c+side];
      assign pick[side][TAIL] = from_tail[2*c+side];
      assign pick[side][FLOOR] = !stays[side];
      assign bound[side][HEAD] = tokens[2*c+side].key;
      assign bound[side][TAIL] = tail_key[2*c+side];
      assign bound[side][FLOOR] = floor_key[2*c+side];
      assign side_open[side] = floor_open[2*c+side] && !stays[side];
    end

    // Compare every left bound with every right bound
    // Every compare starts at registers, and the picks, which wait for the
    // pops, only steer the results.
    // Both children never move up from their tails in one cycle, because only
    // one of them is popped, so that pair is left out.
    always_comb begin
      for (int l = 0; l < SOURCES; l++) begin
        for (int r = 0; r < SOURCES; r++) begin
          if (l == TAIL && r == TAIL) begin
            {right_before[l][r], equal[l][r]} = 2'b00;
          end else begin
            {right_before[l][r], equal[l][r]} = stamp_order(bound[1][r], bound[0][l]);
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

    // Floor at the older bound through one select of the six
    assign take[0] = pick[0] & {SOURCES{!right_older}};
    assign take[1] = pick[1] & {SOURCES{right_older}};

    always_comb begin
      floor_pick = '0;
      for (int side = 0; side < 2; side++) begin
        for (int s = 0; s < SOURCES; s++) begin
          floor_pick |= bound[side][s] & {$bits(stamp_t) {take[side][s]}};
        end
      end
    end

    assign floor_next[c] = floor_pick;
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
