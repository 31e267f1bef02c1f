// Montage consolidation checker

module gz_consolidate_montage_chk #(
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES,
    parameter int LATENCY = 17
) (
    input logic clk,
    input logic rst_n,
    input logic row_valid,
    input gz_pkg::op_t row_op,
    input gz_pkg::row_t row,
    input logic result_valid,
    input gz_pkg::op_t result_op,
    input logic [gz_pkg::MONTAGE_RESULT_W-1:0] result,
    input logic lookup_valid,
    input gz_pkg::symbol_t lookup_symbol
);

  import gz_pkg::LOOKUP_LEAD;
  import gz_pkg::NUM_LEVELS;
  import gz_pkg::venue_mask_t;
  import gz_pkg::side_levels_t;
  import gz_pkg::montage_result_t;
  import gz_montage_ref_pkg::montage;

  // Sorter 10, run marking 1, merge 4 and compaction 2 at 16 venues
  localparam int PRODUCT_LATENCY = 17;
  localparam venue_mask_t USED_VENUES = venue_mask_t'((1 << NUM_VENUES) - 1);

  montage_result_t expected;
  montage_result_t actual;

  logic [LATENCY:1] row_valid_delay;
  montage_result_t expected_delay[1:LATENCY];
  gz_pkg::op_t row_op_delay[1:LATENCY];

  if ((NUM_VENUES == gz_pkg::NUM_VENUES) && (LATENCY != PRODUCT_LATENCY)) begin : g_latency
    $error("montage latency %0d, expected %0d", LATENCY, PRODUCT_LATENCY);
  end

  assign expected = montage(row, row_op.settings.mask & USED_VENUES);
  assign actual   = montage_result_t'(result);

  // Delay the inputs by the latency
  // The delay line is unreset and starts unknown, which the disable clause and
  // the reset of the valid stages cover.
  always_ff @(posedge clk) begin
    row_valid_delay   <= {row_valid_delay[LATENCY-1:1], row_valid};
    expected_delay[1] <= expected;
    row_op_delay[1]   <= row_op;
    for (int stage = 2; stage <= LATENCY; stage++) begin
      expected_delay[stage] <= expected_delay[stage-1];
      row_op_delay[stage]   <= row_op_delay[stage-1];
    end
  end

  // Level 0 to 4 are filled first and an empty level has every field zero
  function automatic logic side_well_formed(side_levels_t levels);
    logic seen_empty;
    seen_empty = 1'b0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (levels[level].venues == '0) begin
        seen_empty = 1'b1;
        if (levels[level] != '0) begin
          return 1'b0;
        end
      end else if (seen_empty) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Fixed latency, both ways
  a_result_follows_row :
  assert property (row_valid |-> ##LATENCY result_valid);
  a_result_has_row :
  assert property (result_valid |-> row_valid_delay[LATENCY]);

  // Specification's montage function
  a_result_matches_reference :
  assert property (result_valid |-> actual == expected_delay[LATENCY]);
  a_levels_well_formed :
  assert property (result_valid |-> side_well_formed(actual.bid) && side_well_formed(actual.ask));

  // Op passes unchanged
  a_op_passes :
  assert property (result_valid |-> result_op == row_op_delay[LATENCY]);

  // Lookup exactly LOOKUP_LEAD cycles ahead
  a_lookup_leads_result :
  assert property (lookup_valid |-> ##LOOKUP_LEAD result_valid);
  a_result_has_lookup :
  assert property (result_valid |-> $past(
      lookup_valid, LOOKUP_LEAD
  ) && ($past(
      lookup_symbol, LOOKUP_LEAD
  ) == result_op.symbol));

  // Control outputs known out of reset
  a_control_known :
  assert property (!$isunknown({result_valid, lookup_valid}));

endmodule

bind gz_consolidate_montage gz_consolidate_montage_chk #(
    .NUM_VENUES(NUM_VENUES),
    .LATENCY(LATENCY)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .row_valid(row_in.valid),
    .row_op(row_in.op),
    .row(row_in.row),
    .result_valid(result_out.valid),
    .result_op(result_out.op),
    .result(result_out.result),
    .lookup_valid(result_out.lookup_valid),
    .lookup_symbol(result_out.lookup_symbol)
);
