// nbbo consolidation checker

module gz_consolidate_nbbo_chk (
    input logic clk,
    input logic rst_n,
    input logic row_valid,
    input gz_pkg::op_t row_op,
    input gz_pkg::row_t row,
    input logic lookup_valid,
    input gz_pkg::symbol_t lookup_symbol,
    input logic result_valid,
    input gz_pkg::op_t result_op,
    input logic [gz_pkg::NBBO_RESULT_W-1:0] result
);

  import gz_pkg::NUM_VENUES;
  import gz_pkg::LOOKUP_LEAD;
  import gz_pkg::TIE_SIZE_TIME_RANK;
  import gz_pkg::rank_t;
  import gz_pkg::stamp_t;
  import gz_pkg::tie_rule_e;
  import gz_pkg::venue_mask_t;
  import gz_pkg::nbbo_result_t;
  import gz_pkg::op_t;
  import gz_pkg::price_t;
  import gz_pkg::row_t;
  import gz_pkg::side_best_t;
  import gz_pkg::size_t;
  import gz_pkg::venue_t;

  localparam int TREE_LATENCY = 4;

  // Selection function of the specification
  // The challenger replaces the current best only when it is strictly
  // preferred. Venues are scanned upwards, so a full tie keeps the lower venue.
  function automatic logic preferred(
      tie_rule_e tie_rule, price_t price, size_t size, stamp_t quote_time, rank_t rank,
      price_t best_price, size_t best_size, stamp_t best_time, rank_t best_rank, logic ask);
    if (price != best_price) begin
      return ask ? (price < best_price) : (price > best_price);
    end
    if (tie_rule == TIE_SIZE_TIME_RANK && size != best_size) begin
      return size > best_size;
    end
    if (quote_time != best_time) begin
      return quote_time < best_time;
    end
    return rank < best_rank;
  endfunction

  function automatic side_best_t best_side(venue_mask_t mask, tie_rule_e tie_rule,
                                           rank_t [NUM_VENUES-1:0] rank, row_t quotes, logic ask);
    side_best_t best = '0;
    stamp_t best_time = '0;
    rank_t best_rank = '0;
    for (int venue = 0; venue < NUM_VENUES; venue++) begin
      price_t price = ask ? quotes[venue].ask_price : quotes[venue].bid_price;
      size_t  size = ask ? quotes[venue].ask_size : quotes[venue].bid_size;
      if (mask[venue] && size != 0) begin
        if (!best.valid || preferred(
                tie_rule,
                price,
                size,
                quotes[venue].quote_time,
                rank[venue],
                best.price,
                best.size,
                best_time,
                best_rank,
                ask
            )) begin
          best = '{valid: 1'b1, price: price, size: size, venue: venue_t'(venue)};
          best_time = quotes[venue].quote_time;
          best_rank = rank[venue];
        end
      end
    end
    return best;
  endfunction

  // Expected results
  logic expect_valid[TREE_LATENCY];
  op_t expect_op[TREE_LATENCY];
  nbbo_result_t expect_result[TREE_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < TREE_LATENCY; stage++) begin
        expect_valid[stage] <= 1'b0;
      end
    end else begin
      expect_valid[0] <= row_valid;
      for (int stage = 1; stage < TREE_LATENCY; stage++) begin
        expect_valid[stage] <= expect_valid[stage-1];
      end
    end
    expect_op[0] <= row_op;
    expect_result[0].bid <= best_side(
        row_op.settings.mask, row_op.settings.tie_rule, row_op.settings.rank, row, 1'b0
    );
    expect_result[0].ask <= best_side(
        row_op.settings.mask, row_op.settings.tie_rule, row_op.settings.rank, row, 1'b1
    );
    for (int stage = 1; stage < TREE_LATENCY; stage++) begin
      expect_op[stage] <= expect_op[stage-1];
      expect_result[stage] <= expect_result[stage-1];
    end
  end

  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == expect_valid[TREE_LATENCY-1])
  else $error("result_out.valid does not follow row_in.valid by %0d cycles", TREE_LATENCY);

  a_result_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result_op == expect_op[TREE_LATENCY-1])
  else $error("result_out.op differs from the op of the row");

  a_result_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result == expect_result[TREE_LATENCY-1])
  else
    $error(
        "symbol %0d result %h, selection function gives %h",
        $sampled(
            result_op.symbol
        ),
        $sampled(
            result
        ),
        $sampled(
            expect_result[TREE_LATENCY-1]
        )
    );

  a_lookup_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> ##LOOKUP_LEAD result_valid && result_op.symbol == $past(
      lookup_symbol, LOOKUP_LEAD
  ))
  else $error("lookup is not followed by its result %0d cycles later", LOOKUP_LEAD);

  a_lookup_every_result :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> $past(
      lookup_valid, LOOKUP_LEAD
  ))
  else $error("result without a lookup %0d cycles earlier", LOOKUP_LEAD);

endmodule

bind gz_consolidate_nbbo gz_consolidate_nbbo_chk u_consolidate_nbbo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .row_valid(row_in.valid),
    .row_op(row_in.op),
    .row(row_in.row),
    .lookup_valid(result_out.lookup_valid),
    .lookup_symbol(result_out.lookup_symbol),
    .result_valid(result_out.valid),
    .result_op(result_out.op),
    .result(result_out.result)
);
