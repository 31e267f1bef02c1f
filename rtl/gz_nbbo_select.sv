// nbbo two-input selector

module gz_nbbo_select #(
    parameter bit ASK = 1'b0
) (
    input gz_pkg::tie_rule_e tie_rule,

    input logic a_eligible,
    input gz_pkg::price_t a_price,
    input gz_pkg::size_t a_size,
    input gz_pkg::stamp_t a_time,
    input gz_pkg::rank_t a_rank,
    input gz_pkg::venue_t a_venue,

    input logic b_eligible,
    input gz_pkg::price_t b_price,
    input gz_pkg::size_t b_size,
    input gz_pkg::stamp_t b_time,
    input gz_pkg::rank_t b_rank,
    input gz_pkg::venue_t b_venue,

    output logic best_eligible,
    output gz_pkg::price_t best_price,
    output gz_pkg::size_t best_size,
    output gz_pkg::stamp_t best_time,
    output gz_pkg::rank_t best_rank,
    output gz_pkg::venue_t best_venue
);

  import gz_pkg::TIE_SIZE_TIME_RANK;

  logic price_better;
  logic price_equal;
  logic size_better;
  logic size_equal;
  logic time_better;
  logic time_equal;
  logic rank_not_worse;
  logic after_time;
  logic after_size;
  logic a_wins_tie;
  logic take_a;

  // Compare every field in parallel
  if (ASK) begin : g_ask
    assign price_better = a_price < b_price;
  end else begin : g_bid
    assign price_better = a_price > b_price;
  end
  assign price_equal = a_price == b_price;
  assign size_better = a_size > b_size;
  assign size_equal = a_size == b_size;
  assign time_better = a_time < b_time;
  assign time_equal = a_time == b_time;
  assign rank_not_worse = a_rank <= b_rank;

  // Resolve equal prices by the tie rule
  // Input a always comes from the lower venues, so a full tie goes to a.
  assign after_time = time_better || (time_equal && rank_not_worse);
  assign after_size = size_better || (size_equal && after_time);
  assign a_wins_tie = (tie_rule == TIE_SIZE_TIME_RANK) ? after_size : after_time;

  // Select
  assign take_a = a_eligible && (!b_eligible || price_better || (price_equal && a_wins_tie));

  assign best_eligible = take_a ? a_eligible : b_eligible;
  assign best_price = take_a ? a_price : b_price;
  assign best_size = take_a ? a_size : b_size;
  assign best_time = take_a ? a_time : b_time;
  assign best_rank = take_a ? a_rank : b_rank;
  assign best_venue = take_a ? a_venue : b_venue;

endmodule
