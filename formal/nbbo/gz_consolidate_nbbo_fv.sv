// nbbo comparator tree proof

module gz_consolidate_nbbo_fv (
    input logic clk,
    input logic rst_n,
    input logic row_valid,
    input gz_pkg::op_t op,
    input gz_pkg::row_t row
);

  import gz_pkg::NUM_VENUES;
  import gz_pkg::TIE_SIZE_TIME_RANK;
  import gz_pkg::row_t;
  import gz_pkg::nbbo_result_t;
  import gz_pkg::op_t;
  import gz_pkg::price_t;
  import gz_pkg::rank_t;
  import gz_pkg::stamp_t;
  import gz_pkg::side_best_t;
  import gz_pkg::size_t;
  import gz_pkg::venue_t;

  localparam int TREE_LATENCY = 4;
  localparam int LOOKUP_STAGE = TREE_LATENCY - gz_pkg::LOOKUP_LEAD - 1;

  gz_row_if row_bus ();
  gz_result_if result_bus ();

  assign row_bus.valid = row_valid;
  assign row_bus.op = op;
  assign row_bus.row = row;

  gz_consolidate_nbbo dut (
      .clk(clk),
      .rst_n(rst_n),
      .row_in(row_bus.sink),
      .result_out(result_bus.source)
  );

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Narrow prices to 4 bits and sizes, times and ranks to 2 bits
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    for (int venue = 0; venue < NUM_VENUES; venue++) begin
      assume (row[venue].bid_price[31:4] == '0);
      assume (row[venue].ask_price[31:4] == '0);
      assume (row[venue].bid_size[23:2] == '0);
      assume (row[venue].ask_size[23:2] == '0);
      assume (row[venue].quote_time[63:2] == '0);
      assume (op.settings.rank[venue][3:2] == '0);
    end
  end

  // Preference of the selection function between two venues of one row
  function automatic logic beats(op_t operation, row_t quotes, logic ask, venue_t venue,
                                 venue_t other);
    price_t price = ask ? quotes[venue].ask_price : quotes[venue].bid_price;
    price_t other_price = ask ? quotes[other].ask_price : quotes[other].bid_price;
    size_t  size = ask ? quotes[venue].ask_size : quotes[venue].bid_size;
    size_t  other_size = ask ? quotes[other].ask_size : quotes[other].bid_size;
    if (price != other_price) begin
      return ask ? (price < other_price) : (price > other_price);
    end
    if (operation.settings.tie_rule == TIE_SIZE_TIME_RANK && size != other_size) begin
      return size > other_size;
    end
    if (quotes[venue].quote_time != quotes[other].quote_time) begin
      return quotes[venue].quote_time < quotes[other].quote_time;
    end
    if (operation.settings.rank[venue] != operation.settings.rank[other]) begin
      return operation.settings.rank[venue] < operation.settings.rank[other];
    end
    return venue < other;
  endfunction

  function automatic logic eligible(op_t operation, row_t quotes, logic ask, venue_t venue);
    return operation.settings.mask[venue] &&
        ((ask ? quotes[venue].ask_size : quotes[venue].bid_size) != '0);
  endfunction

  // Check one side against the selection function
  // The order is total, so a valid side is correct exactly when its venue is
  // eligible, its fields are that venue's, and it beats every other eligible
  // venue. An invalid side is correct when no venue is eligible.
  function automatic logic side_correct(op_t operation, row_t quotes, logic ask, side_best_t side);
    logic correct = 1'b1;
    if (side.valid) begin
      correct &= eligible(operation, quotes, ask, side.venue);
      correct &= side.price == (ask ? quotes[side.venue].ask_price : quotes[side.venue].bid_price);
      correct &= side.size == (ask ? quotes[side.venue].ask_size : quotes[side.venue].bid_size);
      for (int other = 0; other < NUM_VENUES; other++) begin
        if (venue_t'(other) != side.venue && eligible(
                operation, quotes, ask, venue_t'(other)
            )) begin
          correct &= beats(operation, quotes, ask, side.venue, venue_t'(other));
        end
      end
    end else begin
      correct &= side == '0;
      for (int other = 0; other < NUM_VENUES; other++) begin
        correct &= !eligible(operation, quotes, ask, venue_t'(other));
      end
    end
    return correct;
  endfunction

  // Delay each row to its result
  logic [TREE_LATENCY-1:0] expect_valid;
  op_t  [TREE_LATENCY-1:0] expect_op;
  row_t [TREE_LATENCY-1:0] expect_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid <= '0;
    end else begin
      expect_valid <= {expect_valid[TREE_LATENCY-2:0], row_valid};
    end
    expect_op  <= {expect_op[TREE_LATENCY-2:0], op};
    expect_row <= {expect_row[TREE_LATENCY-2:0], row};
  end

  // Check one registered tree node against its own subtree
  // Each node must hold the best eligible venue of the venues below it. These
  // lemmas let the induction take one tree level at a time.
  function automatic logic node_correct(op_t operation, row_t quotes, logic ask, int low, int high,
                                        logic node_eligible, price_t node_price, size_t node_size,
                                        stamp_t node_time, rank_t node_rank, venue_t node_venue);
    logic correct = 1'b1;
    if (node_eligible) begin
      correct &= int'(node_venue) >= low && int'(node_venue) < high;
      correct &= eligible(operation, quotes, ask, node_venue);
      correct &= node_price == (ask ? quotes[node_venue].ask_price : quotes[node_venue].bid_price);
      correct &= node_size == (ask ? quotes[node_venue].ask_size : quotes[node_venue].bid_size);
      correct &= node_time == quotes[node_venue].quote_time;
      correct &= node_rank == operation.settings.rank[node_venue];
      for (int other = low; other < high; other++) begin
        if (venue_t'(other) != node_venue && eligible(
                operation, quotes, ask, venue_t'(other)
            )) begin
          correct &= beats(operation, quotes, ask, node_venue, venue_t'(other));
        end
      end
    end else begin
      for (int other = low; other < high; other++) begin
        correct &= !eligible(operation, quotes, ask, venue_t'(other));
      end
    end
    return correct;
  endfunction

  // Count steps until every stage holds data computed from the inputs
  logic [2:0] steps;

  always_ff @(posedge clk) begin
    if (first_cycle) begin
      steps <= 3'd1;
    end else if (steps != 3'd7) begin
      steps <= steps + 3'd1;
    end
  end

  for (genvar node = 2; node < NUM_VENUES; node++) begin : g_node_lemma
    localparam int LEVEL = TREE_LATENCY + 1 - $clog2(node + 1);
    localparam int SPAN = 1 << LEVEL;
    localparam int LOW = node * SPAN - NUM_VENUES;

    always_comb begin
      if (!first_cycle && int'(steps) >= LEVEL) begin
        assert (node_correct(
            expect_op[LEVEL-1],
            expect_row[LEVEL-1],
            1'b0,
            LOW,
            LOW + SPAN,
            dut.bid_node[node].eligible,
            dut.bid_node[node].price,
            dut.bid_node[node].size,
            dut.bid_node[node].quote_time,
            dut.bid_node[node].rank,
            dut.bid_node[node].venue
        ));
        assert (node_correct(
            expect_op[LEVEL-1],
            expect_row[LEVEL-1],
            1'b1,
            LOW,
            LOW + SPAN,
            dut.ask_node[node].eligible,
            dut.ask_node[node].price,
            dut.ask_node[node].size,
            dut.ask_node[node].quote_time,
            dut.ask_node[node].rank,
            dut.ask_node[node].venue
        ));
      end
    end
  end

  nbbo_result_t result;
  localparam int LAST = TREE_LATENCY - 1;

  assign result = result_bus.result;

  // Compare the tree with the selection function
  always_comb begin
    if (!first_cycle && rst_n) begin
      assert (result_bus.valid == expect_valid[LAST]);
      if (result_bus.valid) begin
        assert (result_bus.op == expect_op[LAST]);
        assert (side_correct(expect_op[LAST], expect_row[LAST], 1'b0, result.bid));
        assert (side_correct(expect_op[LAST], expect_row[LAST], 1'b1, result.ask));
      end
      assert (result_bus.lookup_valid == expect_valid[LOOKUP_STAGE]);
      if (result_bus.lookup_valid) begin
        assert (result_bus.lookup_symbol == expect_op[LOOKUP_STAGE].symbol);
      end
    end
  end

endmodule
