// Sequencer merge tree

module gz_seq_tree
  import gz_pkg::token_t;
  import gz_pkg::stamp_t;
  import gz_pkg::stamp_before;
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
  // takes the older of its children's staying heads and floors a cycle late,
  // which only makes the floor older, so a lone head never passes a token
  // that can still climb to its sibling with an older key.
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
    logic   [1:0] stays;
    stamp_t [1:0] stay_key;
    stamp_t [1:0] side_floor;
    logic   [1:0] side_open;
    logic         right_older;
    logic         left_older;

    // Take each child's head that stays for the next cycle
    // A head popped now climbs into this position and is no longer below it,
    // and the tail then moves up in its place.
    for (genvar side = 0; side < 2; side++) begin : g_side
      assign stays[side] = valid[2*c+side] && (!pop[2*c+side] || from_tail[2*c+side]);
      assign stay_key[side] = from_tail[2*c+side] ? tail_key[2*c+side] : tokens[2*c+side].key;
      assign side_floor[side] = (stays[side] && !stamp_before(
          floor_key[2*c+side], stay_key[side]
      )) ? stay_key[side] : floor_key[2*c+side];
      assign side_open[side] = floor_open[2*c+side] && !(stays[side] && !stamp_before(
          floor_key[2*c+side], stay_key[side]
      ));
    end

    assign right_older = stamp_before(side_floor[1], side_floor[0]);
    assign left_older = stamp_before(side_floor[0], side_floor[1]);
    assign floor_next[c] = right_older ? side_floor[1] : side_floor[0];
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
