// Montage consolidation

module gz_consolidate_montage #(
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES,
    localparam int LOG_VENUES = $clog2(NUM_VENUES),
    localparam int SORT_STAGES = LOG_VENUES * (LOG_VENUES + 1) / 2,
    localparam int MARK_STAGES = 1,
    localparam int MERGE_STAGES = LOG_VENUES,
    localparam int COMPACT_STAGES = 2,
    localparam int LATENCY = SORT_STAGES + MARK_STAGES + MERGE_STAGES + COMPACT_STAGES
) (
    input logic clk,
    input logic rst_n,
    gz_row_if.sink row_in,
    gz_result_if.source result_out
);

  import gz_pkg::LOOKUP_LEAD;
  import gz_pkg::PRICE_W;
  import gz_pkg::SIZE_W;
  import gz_pkg::VENUE_W;
  import gz_pkg::LEVEL_SIZE_W;
  import gz_pkg::price_t;
  import gz_pkg::size_t;
  import gz_pkg::venue_t;
  import gz_pkg::venue_mask_t;
  import gz_pkg::op_t;
  import gz_pkg::side_levels_t;
  import gz_pkg::montage_result_t;

  localparam int KEY_W = 1 + PRICE_W;
  localparam int PAYLOAD_W = SIZE_W + VENUE_W;
  localparam int NUM_SIDES = 2;
  localparam int SIDE_BID = 0;
  localparam int SIDE_ASK = 1;
  localparam int LOOKUP_STAGE = LATENCY - LOOKUP_LEAD;

  logic [LATENCY:1] valid_stage;
  op_t op_stage[1:LATENCY];

  side_levels_t [NUM_SIDES-1:0] levels;
  montage_result_t result;

  if (NUM_VENUES != (1 << LOG_VENUES)) begin : g_venues_check
    $error("NUM_VENUES %0d is not a power of two", NUM_VENUES);
  end

  // Op and valid alongside the data path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_stage <= '0;
    end else begin
      valid_stage <= {valid_stage[LATENCY-1:1], row_in.valid};
    end
  end

  always_ff @(posedge clk) begin
    op_stage[1] <= row_in.op;
    for (int stage = 2; stage <= LATENCY; stage++) begin
      op_stage[stage] <= op_stage[stage-1];
    end
  end

  // One sorter, merge and compaction per side
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_side
    logic [NUM_VENUES-1:0][KEY_W-1:0] candidate_key;
    logic [NUM_VENUES-1:0][PAYLOAD_W-1:0] candidate_payload;
    logic [NUM_VENUES-1:0][KEY_W-1:0] sorted_key;
    logic [NUM_VENUES-1:0][PAYLOAD_W-1:0] sorted_payload;

    logic [NUM_VENUES-1:0] sorted_eligible;
    price_t [NUM_VENUES-1:0] sorted_price;
    size_t [NUM_VENUES-1:0] sorted_size;
    venue_t [NUM_VENUES-1:0] sorted_venue;

    logic [NUM_VENUES-1:0] run_head;
    logic [NUM_VENUES-1:0] run_eligible;
    price_t [NUM_VENUES-1:0] run_price;
    logic [NUM_VENUES-1:0][LEVEL_SIZE_W-1:0] run_size;
    venue_mask_t [NUM_VENUES-1:0] run_venues;

    // Form candidates
    // The sorter puts the largest key first, so ask prices enter inverted and
    // the eligible bit sits on top to send ineligible candidates last.
    always_comb begin
      for (int venue = 0; venue < NUM_VENUES; venue++) begin
        price_t price;
        size_t  size;
        if (side == SIDE_ASK) begin
          price = ~row_in.row[venue].ask_price;
          size  = row_in.row[venue].ask_size;
        end else begin
          price = row_in.row[venue].bid_price;
          size  = row_in.row[venue].bid_size;
        end
        candidate_key[venue] = {row_in.op.settings.mask[venue] && (size != '0), price};
        candidate_payload[venue] = {size, VENUE_W'(venue)};
      end
    end

    gz_bitonic_sorter #(
        .NUM_INPUTS(NUM_VENUES),
        .KEY_W(KEY_W),
        .PAYLOAD_W(PAYLOAD_W)
    ) u_sorter (
        .clk(clk),
        .key_in(candidate_key),
        .payload_in(candidate_payload),
        .key_out(sorted_key),
        .payload_out(sorted_payload)
    );

    // Recover price and fields
    always_comb begin
      for (int lane = 0; lane < NUM_VENUES; lane++) begin
        sorted_eligible[lane] = sorted_key[lane][KEY_W-1];
        if (side == SIDE_ASK) begin
          sorted_price[lane] = ~sorted_key[lane][PRICE_W-1:0];
        end else begin
          sorted_price[lane] = sorted_key[lane][PRICE_W-1:0];
        end
        {sorted_size[lane], sorted_venue[lane]} = sorted_payload[lane];
      end
    end

    gz_montage_merge #(
        .NUM_INPUTS(NUM_VENUES)
    ) u_merge (
        .clk(clk),
        .eligible_in(sorted_eligible),
        .price_in(sorted_price),
        .size_in(sorted_size),
        .venue_in(sorted_venue),
        .head_out(run_head),
        .eligible_out(run_eligible),
        .price_out(run_price),
        .size_out(run_size),
        .venues_out(run_venues)
    );

    gz_montage_compact #(
        .NUM_INPUTS(NUM_VENUES)
    ) u_compact (
        .clk(clk),
        .head_in(run_head),
        .eligible_in(run_eligible),
        .price_in(run_price),
        .size_in(run_size),
        .venues_in(run_venues),
        .levels_out(levels[side])
    );
  end

  // Drive the result and the early lookup
  assign result.bid = levels[SIDE_BID];
  assign result.ask = levels[SIDE_ASK];

  assign result_out.valid = valid_stage[LATENCY];
  assign result_out.op = op_stage[LATENCY];
  assign result_out.result = result;
  assign result_out.lookup_valid = valid_stage[LOOKUP_STAGE];
  assign result_out.lookup_symbol = op_stage[LOOKUP_STAGE].symbol;

endmodule
