// Top-five level compaction

module gz_montage_compact #(
    parameter int NUM_INPUTS = 16
) (
    input logic clk,

    // Run heads with their run totals
    input logic [NUM_INPUTS-1:0] head_in,
    input logic [NUM_INPUTS-1:0] eligible_in,
    input gz_pkg::price_t [NUM_INPUTS-1:0] price_in,
    input logic [NUM_INPUTS-1:0][gz_pkg::LEVEL_SIZE_W-1:0] size_in,
    input gz_pkg::venue_mask_t [NUM_INPUTS-1:0] venues_in,

    output gz_pkg::side_levels_t levels_out
);

  import gz_pkg::NUM_LEVELS;
  import gz_pkg::level_t;
  import gz_pkg::side_levels_t;

  logic [NUM_INPUTS-1:0] select;
  logic [NUM_INPUTS-1:0][NUM_LEVELS-1:0] ahead;

  logic [NUM_INPUTS-1:0] select_q;
  logic [NUM_INPUTS-1:0][NUM_LEVELS-1:0] ahead_q;
  level_t [NUM_INPUTS-1:0] level_q;

  side_levels_t levels_next;

  // Keep eligible run heads only
  assign select   = head_in & eligible_in;

  // Count selected heads ahead of each lane
  // The count is a thermometer code (bit k set when more than k heads lie
  // ahead), so each lane adds one AND-OR level rather than an incrementer.
  assign ahead[0] = '0;

  for (genvar lane = 1; lane < NUM_INPUTS; lane++) begin : g_ahead
    assign ahead[lane] = select[lane-1] ? (ahead[lane-1] | {ahead[lane-1][NUM_LEVELS-2:0], 1'b1}) :
                                          ahead[lane-1];
  end

  always_ff @(posedge clk) begin
    select_q <= select;
    ahead_q  <= ahead;
    for (int lane = 0; lane < NUM_INPUTS; lane++) begin
      level_q[lane].price  <= price_in[lane];
      level_q[lane].size   <= size_in[lane];
      level_q[lane].venues <= venues_in[lane];
    end
  end

  // Thermometer count equal to level
  function automatic logic level_matches(logic [NUM_LEVELS-1:0] count, int level);
    if (level == 0) begin
      return !count[0];
    end
    return count[level-1] && !count[level];
  endfunction

  // Route each selected head to its level
  always_comb begin
    levels_next = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int lane = 0; lane < NUM_INPUTS; lane++) begin
        if (select_q[lane] && level_matches(ahead_q[lane], level)) begin
          levels_next[level] = levels_next[level] | level_q[lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    levels_out <= levels_next;
  end

endmodule
