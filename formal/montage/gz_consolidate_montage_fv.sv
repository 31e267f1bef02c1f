// Montage consolidation proof harness

module gz_consolidate_montage_fv #(
    localparam int PROOF_VENUES  = 4,
    localparam int PROOF_PRICE_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic row_valid,
    input gz_pkg::op_t row_op,
    input gz_pkg::row_t row_free,
    input logic [PROOF_VENUES-1:0][PROOF_PRICE_W-1:0] bid_price,
    input logic [PROOF_VENUES-1:0][PROOF_PRICE_W-1:0] ask_price
);

  import gz_pkg::*;
  import gz_montage_ref_pkg::montage;

  // Sorter 3, run marking 1, merge 2 and compaction 2 at four venues
  localparam int PROOF_LATENCY = 8;
  localparam int SETTLE_W = $clog2(PROOF_LATENCY + 1);

  gz_row_if row_bus ();
  gz_result_if #(.RESULT_W(MONTAGE_RESULT_W)) result_bus ();

  row_t row;
  montage_result_t expected;
  montage_result_t actual;

  logic [PROOF_LATENCY:1] valid_delay;
  montage_result_t expected_delay[1:PROOF_LATENCY];
  op_t op_delay[1:PROOF_LATENCY];

  // Cycles since the start, saturating once every stage holds a traced row
  logic [SETTLE_W-1:0] settle = '0;

  // Narrow prices on the venues in use
  always_comb begin
    row = row_free;
    for (int venue = 0; venue < PROOF_VENUES; venue++) begin
      row[venue].bid_price = price_t'(bid_price[venue]);
      row[venue].ask_price = price_t'(ask_price[venue]);
    end
  end

  assign row_bus.valid = row_valid;
  assign row_bus.op = row_op;
  assign row_bus.row = row;

  gz_consolidate_montage #(
      .NUM_VENUES(PROOF_VENUES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .row_in(row_bus.sink),
      .result_out(result_bus.source)
  );

  // Reference from the specification's montage function
  assign expected = montage(row, row_op.settings.mask & venue_mask_t'((1 << PROOF_VENUES) - 1));
  assign actual   = montage_result_t'(result_bus.result);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay <= '0;
    end else begin
      valid_delay <= {valid_delay[PROOF_LATENCY-1:1], row_valid};
    end
    expected_delay[1] <= expected;
    op_delay[1] <= row_op;
    for (int stage = 2; stage <= PROOF_LATENCY; stage++) begin
      expected_delay[stage] <= expected_delay[stage-1];
      op_delay[stage] <= op_delay[stage-1];
    end
    if (settle != SETTLE_W'(PROOF_LATENCY)) begin
      settle <= settle + 1'b1;
    end
  end

  // Properties once the pipeline holds only traced rows
  always_comb begin
    if (settle == SETTLE_W'(PROOF_LATENCY)) begin
      a_valid_latency : assert (result_bus.valid == valid_delay[PROOF_LATENCY]);
      a_result_matches_reference :
      assert (!result_bus.valid || (actual == expected_delay[PROOF_LATENCY]));
      a_op_passes : assert (!result_bus.valid || (result_bus.op == op_delay[PROOF_LATENCY]));
      a_lookup_lead : assert (result_bus.lookup_valid == valid_delay[PROOF_LATENCY-LOOKUP_LEAD]);
      a_lookup_symbol :
      assert (!result_bus.lookup_valid ||
                               (result_bus.lookup_symbol == op_delay[PROOF_LATENCY-LOOKUP_LEAD].symbol));
    end
  end

endmodule
