// Venue lane: capture, validation and placement

module gz_ingress_lane #(
    parameter  int NUM_SYMBOLS  = gz_pkg::NUM_SYMBOLS,
    parameter  int POOL_DEPTH   = gz_pkg::POOL_DEPTH,
    localparam int POOL_COUNT_W = $clog2(POOL_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Venue port
    input logic handshake,
    input logic [gz_pkg::RECORD_W-1:0] record,
    input gz_pkg::stamp_t capture_stamp,

    // Configuration
    input logic resync,
    input logic [gz_pkg::POOL_LIMIT_W-1:0] pool_limit,

    // Reserved queue
    input logic room,
    input logic room_for_two,
    output logic write_valid,
    output gz_pkg::entry_t write_entry,

    // Overflow path
    output logic spill_valid,
    output logic spill_move,
    output gz_pkg::entry_t spill_entry,
    input logic spill_grant,
    input logic [POOL_COUNT_W-1:0] pool_count,
    input logic pool_empty,
    output logic overflow_busy,

    // Issue
    input logic pop,

    // Events
    output logic accepted,
    output logic rejected,
    output logic dropped,
    output logic gap,
    output logic alive,
    output logic resynced,
    output logic [gz_pkg::DEPTH_W-1:0] depth
);
  import gz_pkg::*;

  localparam int OCCUPANCY_W = POOL_LIMIT_W + 1;
  localparam int HALF_W = SEQ_W / 2;

  typedef struct packed {
    logic high_less;
    logic high_equal;
    logic low_less;
    logic low_equal;
  } half_compare_t;

  // Compare a sequence number with an expected one, one half at a time
  function automatic half_compare_t compare_halves(logic [SEQ_W-1:0] number,
                                                   logic [SEQ_W-1:0] reference);
    half_compare_t result;
    result.high_less  = (number[SEQ_W-1:HALF_W] < reference[SEQ_W-1:HALF_W]);
    result.high_equal = (number[SEQ_W-1:HALF_W] == reference[SEQ_W-1:HALF_W]);
    result.low_less   = (number[HALF_W-1:0] < reference[HALF_W-1:0]);
    result.low_equal  = (number[HALF_W-1:0] == reference[HALF_W-1:0]);
    return result;
  endfunction

  // Capture stage
  // Reserved record bits are ignored, and synthesis removes their flops.
  logic capture_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  record_t capture_record;
  /* verilator lint_on UNUSEDSIGNAL */

  // Validation stage
  logic [1:0][SEQ_W-1:0] expected_bank;
  logic expected_side;
  logic [SEQ_W-1:0] expected;
  logic [SEQ_W-1:0] candidate;
  logic [HALF_W-1:0] candidate_low;
  logic [HALF_W-1:0] candidate_high;
  logic [HALF_W-1:0] candidate_high_up;
  logic candidate_carry;
  logic expected_known;
  logic resync_pending;
  logic sets_expected;
  logic in_range;
  logic crossed;
  logic record_check;
  logic record_heartbeat;
  entry_t checked_entry;

  // Placement stage
  logic place_check;
  logic place_sets;
  logic place_valid_record;
  logic candidate_taken;
  localparam logic [DEPTH_W-1:0] TWO_ENTRIES = 2;

  logic [DEPTH_W-1:0] depth_up;
  logic [DEPTH_W-1:0] depth_down;
  half_compare_t versus_expected;
  half_compare_t versus_candidate;
  half_compare_t versus_current;
  logic behind;
  logic ahead;
  logic takes_number;
  logic place_request;
  logic place_reject;
  logic place_heartbeat;
  logic place_gap_ahead;
  logic place_resynced;
  entry_t place_entry;
  logic gap_note;
  logic spill_free;
  logic move_room;
  logic [OCCUPANCY_W-1:0] occupancy;
  logic under_limit;
  logic to_spill;
  logic drop;
  logic stored;
  entry_t marked_entry;

  // Capture the beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
    end else begin
      capture_valid <= handshake;
    end
  end

  always_ff @(posedge clk) begin
    if (handshake) begin
      capture_record <= record_t'(record);
    end
  end

  // Check the record fields
  assign record_heartbeat = capture_record.heartbeat;
  assign record_check = capture_valid && !record_heartbeat;
  assign sets_expected = !expected_known || resync_pending;
  assign in_range = (capture_record.symbol < NUM_SYMBOLS);
  assign crossed = !capture_record.clear && (capture_record.bid_size != '0)
      && (capture_record.ask_size != '0) && (capture_record.bid_price >= capture_record.ask_price);

  // Compare the sequence number in halves
  // The verdict of the record ahead is not known yet, so the number is
  // compared with both values the expected number can take. The halves are
  // joined in the placement stage, and no stage holds a 64-bit compare.
  always_ff @(posedge clk) begin
    if (record_check) begin
      versus_expected  <= compare_halves(capture_record.sequence_number, expected);
      versus_candidate <= compare_halves(capture_record.sequence_number, candidate);
    end
  end

  // Keep the next number as separate halves
  // Synthesis builds a 64-bit increment as one carry chain, so both high
  // halves are kept and the low half's carry picks one in the next cycle.
  always_ff @(posedge clk) begin
    if (record_check) begin
      candidate_low <= capture_record.sequence_number[HALF_W-1:0] + 1'b1;
      candidate_high <= capture_record.sequence_number[SEQ_W-1:HALF_W];
      candidate_high_up <= capture_record.sequence_number[SEQ_W-1:HALF_W] + 1'b1;
      candidate_carry <= &capture_record.sequence_number[HALF_W-1:0];
    end
  end

  assign candidate = {candidate_carry ? candidate_high_up : candidate_high, candidate_low};

  // Fold the judged record into the expected number
  // The candidate is written to the bank not in use every cycle, and a
  // record that takes its number only flips the side. A load of the expected
  // number itself would hang all 64 bits on takes_number, which then reaches
  // the reserved queue late.
  always_ff @(posedge clk) begin
    expected_bank[!expected_side] <= candidate;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_side <= 1'b0;
    end else if (takes_number) begin
      expected_side <= !expected_side;
    end
  end

  assign expected = expected_bank[expected_side];

  // Track the expected number and RESYNC requests
  // A request that arrives while an older one is consumed stays pending for
  // the next record.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_known <= 1'b0;
      resync_pending <= 1'b0;
    end else begin
      if (record_check) begin
        expected_known <= 1'b1;
      end
      resync_pending <= resync || (resync_pending && !record_check);
    end
  end

  // Form the entry
  always_comb begin
    checked_entry = '0;
    checked_entry.stamp = capture_stamp;
    checked_entry.clear = capture_record.clear;
    checked_entry.ask_size = capture_record.ask_size;
    checked_entry.bid_size = capture_record.bid_size;
    checked_entry.ask_price = capture_record.ask_price;
    checked_entry.bid_price = capture_record.bid_price;
    checked_entry.symbol = capture_record.symbol[SYMBOL_W-1:0];
  end

  // Register the checks
  // A take-up is not reported when a newer request arrives in the same or the
  // next cycle, so the control block keeps showing that request as waiting.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      place_check <= 1'b0;
      place_sets <= 1'b0;
      place_valid_record <= 1'b0;
      place_heartbeat <= 1'b0;
      place_resynced <= 1'b0;
      candidate_taken <= 1'b0;
    end else begin
      place_check <= record_check;
      place_sets <= sets_expected;
      place_valid_record <= in_range && !crossed;
      place_heartbeat <= capture_valid && record_heartbeat;
      place_resynced <= record_check && resync_pending && !resync;
      candidate_taken <= takes_number;
    end
  end

  // Join the halves against the current expected number
  assign versus_current = candidate_taken ? versus_candidate : versus_expected;
  assign behind = !place_sets && (versus_current.high_less
      || (versus_current.high_equal && versus_current.low_less));
  assign ahead = !place_sets && !(versus_current.high_equal && versus_current.low_equal);
  assign takes_number = place_check && !behind;

  // Give the verdict
  assign place_request = takes_number && place_valid_record;
  assign place_reject = place_check && (behind || !place_valid_record);
  assign place_gap_ahead = takes_number && ahead;

  always_ff @(posedge clk) begin
    if (capture_valid) begin
      place_entry <= checked_entry;
    end
  end

  // Move the spill register to the reserved queue once the pool is clear
  // With no pool entry and no refill in flight the entry lands at once instead
  // of passing the pool, so a venue that lives in the pool returns to direct
  // writes at its next arrival gaps. The room test looks a cycle back at room
  // for two, which keeps the reserved queue's flags off the path into the
  // spill arbiter.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_room <= 1'b0;
    end else begin
      move_room <= room_for_two;
    end
  end

  assign spill_move = spill_valid && pool_empty && move_room;

  // Choose reserved queue, spill register or drop
  // The spill register can take a new entry in the cycle its old one leaves,
  // so a lone venue in the pool keeps one entry a cycle.
  assign overflow_busy = spill_valid || !pool_empty;
  assign spill_free = !spill_valid || spill_grant || spill_move;
  assign occupancy = OCCUPANCY_W'(pool_count) + OCCUPANCY_W'(spill_valid);
  assign under_limit = (occupancy < OCCUPANCY_W'(pool_limit));
  assign write_valid = place_request && room && !overflow_busy;
  assign to_spill = place_request && !write_valid && spill_free && under_limit;
  assign drop = place_request && !write_valid && !to_spill;
  assign stored = write_valid || to_spill;

  always_comb begin
    marked_entry = place_entry;
    marked_entry.gap = place_gap_ahead || gap_note;
  end

  assign write_entry = marked_entry;

  // Carry a gap to the next stored entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_note <= 1'b0;
    end else if (stored) begin
      gap_note <= 1'b0;
    end else if (drop || place_gap_ahead) begin
      gap_note <= 1'b1;
    end
  end

  // Hold the spill register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spill_valid <= 1'b0;
    end else if (to_spill) begin
      spill_valid <= 1'b1;
    end else if (spill_grant || spill_move) begin
      spill_valid <= 1'b0;
    end
  end

  // Load the spill entry whenever the register is free
  // The load enable is kept apart from to_spill, so its 192 loads stay off
  // the path into the depth and event registers. An entry loaded without a
  // spill is never read, because spill_valid stays low.
  always_ff @(posedge clk) begin
    if (place_check && spill_free) begin
      spill_entry <= marked_entry;
    end
  end

  // Report events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 1'b0;
      rejected <= 1'b0;
      dropped <= 1'b0;
      gap <= 1'b0;
      alive <= 1'b0;
      resynced <= 1'b0;
    end else begin
      accepted <= stored || place_heartbeat;
      rejected <= place_reject;
      dropped <= drop;
      gap <= place_gap_ahead || drop;
      alive <= place_request || place_heartbeat;
      resynced <= place_resynced && !resync;
    end
  end

  // Step the depth by a select among precomputed neighbours
  // The store decision arrives late in the cycle, so it drives only a mux and
  // the adders work from registers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      depth <= '0;
      depth_up <= DEPTH_W'(1);
      depth_down <= '1;
    end else if (stored && !pop) begin
      depth <= depth_up;
      depth_up <= depth + TWO_ENTRIES;
      depth_down <= depth;
    end else if (pop && !stored) begin
      depth <= depth_down;
      depth_up <= depth;
      depth_down <= depth - TWO_ENTRIES;
    end
  end

endmodule
