// nbbo consolidation

module gz_consolidate_nbbo (
    input logic clk,
    input logic rst_n,
    gz_row_if.sink row_in,
    gz_result_if.source result_out
);

  import gz_pkg::NUM_VENUES;
  import gz_pkg::column_t;
  import gz_pkg::nbbo_result_t;
  import gz_pkg::op_t;
  import gz_pkg::price_t;
  import gz_pkg::rank_t;
  import gz_pkg::size_t;
  import gz_pkg::stamp_t;
  import gz_pkg::tie_rule_e;
  import gz_pkg::venue_t;

  localparam int TREE_LEVELS = $clog2(NUM_VENUES);

  typedef struct packed {
    logic   eligible;
    price_t price;
    size_t  size;
    stamp_t quote_time;
    rank_t  rank;
    venue_t venue;
  } candidate_t;

  // Pipeline registers, stage n holding the winners of tree level n
  logic [TREE_LEVELS:1] stage_valid;
  op_t [TREE_LEVELS:1] stage_op;
  tie_rule_e [TREE_LEVELS:1] level_rule;

  // Tree nodes in heap order, node 1 being the root
  candidate_t [NUM_VENUES-1:0] bid_leaf;
  candidate_t [NUM_VENUES-1:0] ask_leaf;
  candidate_t [NUM_VENUES-1:2] bid_node;
  candidate_t [NUM_VENUES-1:2] ask_node;
  candidate_t [NUM_VENUES-1:1] bid_next;
  candidate_t [NUM_VENUES-1:1] ask_next;

  nbbo_result_t result;

  // Form the leaves from the row
  for (genvar venue = 0; venue < NUM_VENUES; venue++) begin : g_leaf
    column_t column;
    logic enabled;

    assign column = row_in.row[venue];
    assign enabled = row_in.op.settings.mask[venue];

    assign bid_leaf[venue] = '{
            eligible: enabled && (column.bid_size != '0),
            price: column.bid_price,
            size: column.bid_size,
            quote_time: column.quote_time,
            rank: row_in.op.settings.rank[venue],
            venue: venue_t'(venue)
        };
    assign ask_leaf[venue] = '{
            eligible: enabled && (column.ask_size != '0),
            price: column.ask_price,
            size: column.ask_size,
            quote_time: column.quote_time,
            rank: row_in.op.settings.rank[venue],
            venue: venue_t'(venue)
        };
  end

  // Take each level's tie rule from the op entering it
  assign level_rule[1] = row_in.op.settings.tie_rule;
  for (genvar level = 2; level <= TREE_LEVELS; level++) begin : g_rule
    assign level_rule[level] = stage_op[level-1].settings.tie_rule;
  end

  // Select one level per stage
  for (genvar node = 1; node < NUM_VENUES; node++) begin : g_node
    localparam int LEVEL = TREE_LEVELS + 1 - $clog2(node + 1);

    candidate_t bid_a;
    candidate_t bid_b;
    candidate_t ask_a;
    candidate_t ask_b;

    if (2 * node >= NUM_VENUES) begin : g_from_leaf
      assign bid_a = bid_leaf[2*node-NUM_VENUES];
      assign bid_b = bid_leaf[2*node+1-NUM_VENUES];
      assign ask_a = ask_leaf[2*node-NUM_VENUES];
      assign ask_b = ask_leaf[2*node+1-NUM_VENUES];
    end else begin : g_from_node
      assign bid_a = bid_node[2*node];
      assign bid_b = bid_node[2*node+1];
      assign ask_a = ask_node[2*node];
      assign ask_b = ask_node[2*node+1];
    end

    gz_nbbo_select #(
        .ASK(1'b0)
    ) u_bid (
        .tie_rule(level_rule[LEVEL]),
        .a_eligible(bid_a.eligible),
        .a_price(bid_a.price),
        .a_size(bid_a.size),
        .a_time(bid_a.quote_time),
        .a_rank(bid_a.rank),
        .a_venue(bid_a.venue),
        .b_eligible(bid_b.eligible),
        .b_price(bid_b.price),
        .b_size(bid_b.size),
        .b_time(bid_b.quote_time),
        .b_rank(bid_b.rank),
        .b_venue(bid_b.venue),
        .best_eligible(bid_next[node].eligible),
        .best_price(bid_next[node].price),
        .best_size(bid_next[node].size),
        .best_time(bid_next[node].quote_time),
        .best_rank(bid_next[node].rank),
        .best_venue(bid_next[node].venue)
    );

    gz_nbbo_select #(
        .ASK(1'b1)
    ) u_ask (
        .tie_rule(level_rule[LEVEL]),
        .a_eligible(ask_a.eligible),
        .a_price(ask_a.price),
        .a_size(ask_a.size),
        .a_time(ask_a.quote_time),
        .a_rank(ask_a.rank),
        .a_venue(ask_a.venue),
        .b_eligible(ask_b.eligible),
        .b_price(ask_b.price),
        .b_size(ask_b.size),
        .b_time(ask_b.quote_time),
        .b_rank(ask_b.rank),
        .b_venue(ask_b.venue),
        .best_eligible(ask_next[node].eligible),
        .best_price(ask_next[node].price),
        .best_size(ask_next[node].size),
        .best_time(ask_next[node].quote_time),
        .best_rank(ask_next[node].rank),
        .best_venue(ask_next[node].venue)
    );
  end

  // Register the winners below the root
  always_ff @(posedge clk) begin
    bid_node <= bid_next[NUM_VENUES-1:2];
    ask_node <= ask_next[NUM_VENUES-1:2];
  end

  // Advance the op
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[TREE_LEVELS-1:1], row_in.valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_op[1] <= row_in.op;
    for (int level = 2; level <= TREE_LEVELS; level++) begin
      stage_op[level] <= stage_op[level-1];
    end
  end

  // Register the result, with an invalid side all zero
  always_ff @(posedge clk) begin
    result.bid <= '0;
    result.ask <= '0;
    if (bid_next[1].eligible) begin
      result.bid <= '{
          valid: 1'b1,
          price: bid_next[1].price,
          size: bid_next[1].size,
          venue: bid_next[1].venue
      };
    end
    if (ask_next[1].eligible) begin
      result.ask <= '{
          valid: 1'b1,
          price: ask_next[1].price,
          size: ask_next[1].size,
          venue: ask_next[1].venue
      };
    end
  end

  // Drive the result port
  assign result_out.lookup_valid = stage_valid[TREE_LEVELS-gz_pkg::LOOKUP_LEAD];
  assign result_out.lookup_symbol = stage_op[TREE_LEVELS-gz_pkg::LOOKUP_LEAD].symbol;
  assign result_out.valid = stage_valid[TREE_LEVELS];
  assign result_out.op = stage_op[TREE_LEVELS];
  assign result_out.result = result;

endmodule
