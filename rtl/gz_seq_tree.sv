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
    input  logic   [NUM_VENUES-1:0] leaf_pending,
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
        .left_pop(pop[2*n]),
        .right_valid(valid[2*n+1]),
        .right_token(tokens[2*n+1]),
        .right_tail_key(tail_key[2*n+1]),
        .right_push_key(push_key[2*n+1]),
        .right_from_tail(from_tail[2*n+1]),
        .right_from_push(from_push[2*n+1]),
        .right_below(below[2*n+1]),
        .right_floor_key(floor_key[2*n+1]),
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
  // A leaf's next token is keyed no earlier than its candidate's key, or than
  // the fresh time when it has none. Each node takes the older of its
  // children's heads and floors a cycle late, which only makes the floor
  // older, so a lone head never passes a token that can still climb to its
  // sibling with an older key.
  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_leaf_floor
    assign floor_next[NUM_VENUES+v] = leaf_pending[v] ? leaf_push_key[v] : fresh_time;
  end

  for (genvar c = 2; c < NUM_VENUES; c++) begin : g_node_floor
    stamp_t left_floor;
    stamp_t right_floor;

    assign left_floor = (valid[2*c] && stamp_before(
        tokens[2*c].key, floor_key[2*c]
    )) ? tokens[2*c].key : floor_key[2*c];
    assign right_floor = (valid[2*c+1] && stamp_before(
        tokens[2*c+1].key, floor_key[2*c+1]
    )) ? tokens[2*c+1].key : floor_key[2*c+1];
    assign floor_next[c] = stamp_before(right_floor, left_floor) ? right_floor : left_floor;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_key <= '0;
    end else begin
      floor_key <= floor_next;
    end
  end

  assign pop[1] = root_pop;
  assign root_valid = valid[1];
  assign root_token = tokens[1];

endmodule
