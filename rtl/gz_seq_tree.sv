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
  stamp_t [LAST:2] clear_time;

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
        .left_clear_time(clear_time[2*n]),
        .left_pop(pop[2*n]),
        .right_valid(valid[2*n+1]),
        .right_token(tokens[2*n+1]),
        .right_tail_key(tail_key[2*n+1]),
        .right_push_key(push_key[2*n+1]),
        .right_from_tail(from_tail[2*n+1]),
        .right_from_push(from_push[2*n+1]),
        .right_below(below[2*n+1]),
        .right_clear_time(clear_time[2*n+1]),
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

  // Record, while a subtree is empty, the oldest key that can still enter it.
  // Every token climbing there later carries this key or a later one.
  for (genvar c = 2; c <= LAST; c++) begin : g_clear
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        clear_time[c] <= '0;
      end else if (!valid[c] && !below[c]) begin
        clear_time[c] <= fresh_time;
      end
    end
  end

  assign pop[1] = root_pop;
  assign root_valid = valid[1];
  assign root_token = tokens[1];

endmodule
