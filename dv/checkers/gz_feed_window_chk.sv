// Reorder window checker

module gz_feed_window_chk #(
    parameter int WINDOW = gz_feed_pkg::WINDOW,
    localparam int SLOT_W = $clog2(WINDOW),
    localparam int CREDIT_W = $clog2(gz_feed_pkg::EGRESS_DEPTH + 1),
    localparam int OCCUPANCY_W = $clog2(WINDOW + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Feed position and bitmap
    input logic started,
    input gz_feed_pkg::seq_t expected,
    input gz_feed_pkg::seq_t highest,
    input logic [WINDOW-1:0] present,
    input logic jump,
    input gz_feed_pkg::seq_t jump_span,
    input logic landing_store,
    input gz_feed_pkg::seq_t write_sequence,
    input logic write_valid,
    input logic [OCCUPANCY_W-1:0] occupancy,

    // Search
    input logic commit_due,
    input logic running,
    input gz_feed_pkg::seq_t search_base,

    // Egress
    input logic push,
    input gz_feed_pkg::egress_beat_t beat,
    input logic formed,
    input logic credit,
    input logic [CREDIT_W-1:0] credits,

    // Loss handshake
    input logic loss_valid,
    input logic loss_ready,
    input logic loss_forced,
    input gz_feed_pkg::seq_t loss_limit,

    // E, its copies and the refresh after a start or a jump
    input logic ended,
    input logic refresh,
    input logic refresh_middle,
    input logic refresh_late,
    input gz_feed_pkg::seq_t expected_copy,
    input gz_feed_pkg::seq_t expected_base,
    input gz_feed_pkg::seq_t expected_plus,
    input gz_feed_pkg::seq_t expected_limit,
    input gz_feed_pkg::seq_t expected_plus_limit,
    input gz_feed_pkg::seq_t expected_forced,
    input logic [SLOT_W-1:0] expected_slot,
    input logic [SLOT_W-1:0] read_address,
    input logic [WINDOW-1:0] expected_slots,
    input logic end_known,
    input gz_feed_pkg::seq_t end_sequence,

    // Write stage
    input logic [SLOT_W-1:0] write_address,
    input logic [WINDOW-1:0] write_slots,
    input logic write_at_expected,
    input gz_feed_pkg::entry_t write_entry,

    // Search, jump and tail
    input logic search_idle,
    input logic jump_beat,
    input gz_feed_pkg::seq_t jump_base,
    input gz_feed_pkg::seq_t jump_beat_span,
    input logic tail_valid,
    input gz_feed_pkg::seq_t tail_start,
    input gz_feed_pkg::seq_t tail_left,

    // Beat stage and RAM read
    input logic beat_valid,
    input gz_feed_pkg::beat_kind_e beat_kind,
    input gz_feed_pkg::seq_t beat_sequence,
    input gz_feed_pkg::gap_count_t beat_count,
    input logic beat_from_ram,
    input gz_feed_pkg::entry_t beat_stage_entry,
    input logic ram_read
);
  import gz_feed_pkg::*;

  int unsigned failures;
  seq_t owner[WINDOW];
  logic stray;
  logic owner_over;
  logic source_missing;
  logic [OCCUPANCY_W-1:0] count;
  logic passed_valid;
  logic egress_known;
  seq_t egress_next;

  initial failures = 0;

  // Follow the number and entry each slot stands for
  entry_t stored[WINDOW];
  entry_t read_expected;

  always_ff @(posedge clk) begin
    if (landing_store) begin
      owner[write_sequence[SLOT_W-1:0]]  <= write_sequence;
      stored[write_sequence[SLOT_W-1:0]] <= write_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      read_expected <= stored[read_address];
    end
  end

  always_comb begin
    stray = 1'b0;
    count = '0;
    owner_over = 1'b0;
    source_missing = 1'b0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      if (present[slot]) begin
        count = count + 1'b1;
        if (owner[slot] < expected || owner[slot] >= expected + seq_t'(WINDOW)
            || owner[slot][SLOT_W-1:0] != SLOT_W'(slot)) begin
          stray = 1'b1;
        end
        if (owner[slot] >= highest) owner_over = 1'b1;
        if (stored[slot].source == INPUT_NONE) source_missing = 1'b1;
      end
    end
  end

  // Each property is disabled on the sampled rst_n. The current value, which
  // disable iff reads, is already high at the edge that ends a reset and
  // would let that edge judge the reset cycle.

  a_valid_in_window :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !stray)
  else begin
    failures++;
    $error("a valid bit stands for a number outside [E, E + WINDOW)");
  end

  a_occupancy :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) occupancy == count)
  else begin
    failures++;
    $error("occupancy %0d differs from the bitmap count %0d", occupancy, count);
  end

  a_write_in_window :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      started && write_valid |-> write_sequence >= expected && write_sequence < expected + seq_t'(WINDOW)
      && !present[write_sequence[SLOT_W-1:0]])
  else begin
    failures++;
    $error("write stage %0d outside the window or over a valid entry", write_sequence);
  end

  // Find a valid bit in [E, T) of a jump
  always_comb begin
    passed_valid = 1'b0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      logic [SLOT_W-1:0] distance;
      distance = SLOT_W'(slot) - expected[SLOT_W-1:0];
      if (present[slot] && (jump_span >= seq_t'(WINDOW) || seq_t'(distance) < jump_span)) begin
        passed_valid = 1'b1;
      end
    end
  end

  a_jump_over_nothing :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) jump |-> !passed_valid)
  else begin
    failures++;
    $error("a jump passes a valid entry");
  end

  a_search_base :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      running && commit_due |-> search_base == expected)
  else begin
    failures++;
    $error("search result for %0d used at E %0d", search_base, expected);
  end

  a_highest :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) started |-> highest >= expected)
  else begin
    failures++;
    $error("H below E");
  end

  // Egress credits
  a_credit_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) int'(credits) <= EGRESS_DEPTH)
  else begin
    failures++;
    $error("credits %0d above the egress depth", credits);
  end

  a_credit_spent :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) formed |-> credits != '0)
  else begin
    failures++;
    $error("beat formed without a credit");
  end

  a_credit_return :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      credit |-> int'(credits) < EGRESS_DEPTH || formed)
  else begin
    failures++;
    $error("credit returned with every credit at hand");
  end

  // Egress numbers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_known <= 1'b0;
    end else if (push) begin
      egress_known <= 1'b1;
      egress_next  <= beat.user.sequence_number + seq_t'(beat.user.count);
    end else if (enable && !started) begin
      egress_known <= 1'b0;
    end
  end

  a_egress_contiguous :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      push && egress_known |-> beat.user.sequence_number == egress_next)
  else begin
    failures++;
    $error("egress beat %0d, expected %0d", beat.user.sequence_number, egress_next);
  end

  a_gap_count :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      push && beat.user.kind == BEAT_GAP |-> beat.user.count != '0)
  else begin
    failures++;
    $error("empty gap beat");
  end

  // Loss handshake
  a_loss_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      loss_valid && !loss_ready |=> loss_valid && $stable(
      loss_forced
  ) && $stable(
      loss_limit
  ))
  else begin
    failures++;
    $error("loss request changed before it was accepted");
  end

  a_loss_ready :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) loss_ready |-> loss_valid)
  else begin
    failures++;
    $error("loss accepted with no request");
  end

  // State invariants of the order proof
  // Each holds in every state reached, so that the proof can assume it in
  // the cycles before the one it checks.
  logic refreshing;
  logic [2:0] refresh_bits;
  seq_t pending;

  assign refreshing   = refresh || refresh_middle || refresh_late;
  assign refresh_bits = {refresh, refresh_middle, refresh_late};

  a_expected_copies :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      started && !refresh |-> expected_copy == expected && expected_base == expected
      && expected_slot == expected[SLOT_W-1:0] && read_address == expected[SLOT_W-1:0])
  else begin
    failures++;
    $error("a copy of E differs from E %0d", expected);
  end

  a_expected_slots :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      started && !refresh && !refresh_middle |-> expected_slots == WINDOW'(1) << expected[SLOT_W-1:0])
  else begin
    failures++;
    $error("one-hot E differs from E %0d", expected);
  end

  a_expected_ends :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      started && !refreshing |-> expected_plus == expected + 1'b1
      && expected_limit == expected + seq_t'(WINDOW) && expected_plus_limit == expected + seq_t'(WINDOW + 1)
      && expected_forced == expected + seq_t'(((WINDOW / 2 > 1) ? WINDOW / 2 : 1) - 1))
  else begin
    failures++;
    $error("E + 1 or a window end differs from E %0d", expected);
  end

  a_refresh :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (refresh_bits & (refresh_bits - 1'b1)) == '0 && (!refreshing || (started && search_idle))
      && (!jump_beat || refresh))
  else begin
    failures++;
    $error("refresh cycles overlap, or a search runs in one");
  end

  a_stopped :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !started |-> !ended && !end_known && !refreshing && !jump_beat && search_idle && !tail_valid
      && present == '0 && !write_valid)
  else begin
    failures++;
    $error("state left over while the feed is stopped");
  end

  a_ended :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      ended |-> end_known && end_sequence == expected && !tail_valid && !jump_beat)
  else begin
    failures++;
    $error("ended away from the end number, or with a gap still to send");
  end

  a_valid_below_highest :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !owner_over && !source_missing)
  else begin
    failures++;
    $error("a valid entry at or above H, or without a source");
  end

  a_write_stage :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      write_valid |-> write_sequence < highest && write_address == write_sequence[SLOT_W-1:0]
      && write_slots == WINDOW'(1) << write_address && write_at_expected == (write_sequence == expected)
      && write_entry.source != INPUT_NONE)
  else begin
    failures++;
    $error("write stage %0d inconsistent", write_sequence);
  end

  a_write_slots_idle :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !write_valid |-> write_slots == '0)
  else begin
    failures++;
    $error("write slot set with no write");
  end

  a_search_frozen :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (search_idle || (started && !tail_valid)) && (!commit_due || !write_valid))
  else begin
    failures++;
    $error("a search runs beside a tail, or a write lands at its commit");
  end

  a_jump_beat :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      jump_beat |-> !tail_valid && jump_base <= expected && expected == jump_base + jump_beat_span
      && jump_beat_span != '0)
  else begin
    failures++;
    $error("jump beat from %0d does not end at E %0d", jump_base, expected);
  end

  a_tail :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      tail_valid |-> !refresh && tail_start < expected && expected == tail_start + tail_left
      && tail_left != '0)
  else begin
    failures++;
    $error("gap tail from %0d does not end at E %0d", tail_start, expected);
  end

  // The beat stage and the pending gap continue from the last beat pushed
  assign pending = beat_valid ? beat_sequence + seq_t'(beat_count) : egress_next;

  a_beat_stage :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      beat_valid |-> (beat_kind == BEAT_MESSAGE && beat_count == gap_count_t'(1)
      && beat_stage_entry.source != INPUT_NONE) || (beat_kind == BEAT_GAP && beat_count != '0
      && !beat_from_ram) || (beat_kind == BEAT_END_OF_SESSION && beat_count == '0 && !beat_from_ram
      && (ended || !started)))
  else begin
    failures++;
    $error("beat stage holds kind %0d with count %0d", beat_kind, beat_count);
  end

  a_beat_next :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      beat_valid && egress_known |-> beat_sequence == egress_next)
  else begin
    failures++;
    $error("beat stage %0d, expected %0d", beat_sequence, egress_next);
  end

  a_pending :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      started && egress_known |-> (jump_beat ? pending == jump_base
      : (tail_valid ? pending == tail_start : pending == expected)))
  else begin
    failures++;
    $error("next beat %0d does not continue at E %0d or the pending gap", pending, expected);
  end

  // Nothing is formed after the end-of-session beat
  logic egress_ended;
  logic [CREDIT_W-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_ended <= 1'b0;
    end else if (push) begin
      egress_ended <= beat.user.kind == BEAT_END_OF_SESSION;
    end else if (enable && !started) begin
      egress_ended <= 1'b0;
    end
  end

  a_end_last :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (!egress_ended || (!beat_valid && !jump_beat && (ended || !started)))
      && (!(started && ended) || egress_ended || (beat_valid && beat_kind == BEAT_END_OF_SESSION)))
  else begin
    failures++;
    $error("a beat formed after the end of session, or the end beat missing");
  end

  // Every credit is at hand, in the beat stage or out with a pushed beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + CREDIT_W'(push) - CREDIT_W'(credit);
    end
  end

  a_credits :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      int'(credits) + int'(outstanding) + int'(beat_valid) == EGRESS_DEPTH)
  else begin
    failures++;
    $error("credits %0d and %0d beats out do not add up", credits, outstanding);
  end

  a_ram_read :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      beat_valid && beat_from_ram |-> beat_stage_entry == read_expected)
  else begin
    failures++;
    $error("RAM read of E returns an entry other than the one written");
  end

endmodule

bind gz_feed_window gz_feed_window_chk #(
    .WINDOW(WINDOW)
) u_window_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(config_bus.settings.enable),
    .started(started_q),
    .expected(expected_q),
    .highest(window.highest),
    .present(present_q),
    .jump(drain == DRAIN_JUMP),
    .jump_span(jump_bus.span),
    .landing_store(landing_store),
    .write_sequence(write_sequence_q),
    .write_valid(write_valid_q),
    .occupancy(occupancy_q),
    .commit_due(jump_bus.commit_due),
    .running(running),
    .search_base(jump_bus.search_base),
    .push(egress.push),
    .beat(egress.beat),
    .formed(formed),
    .credit(egress.credit),
    .credits(credits_q),
    .loss_valid(loss.loss_valid),
    .loss_ready(loss.loss_ready),
    .loss_forced(loss.loss_forced),
    .loss_limit(loss.loss_limit),
    .ended(ended_q),
    .refresh(refresh_q),
    .refresh_middle(refresh_middle_q),
    .refresh_late(refresh_late_q),
    .expected_copy(expected_copy_q),
    .expected_base(expected_base_q),
    .expected_plus(expected_plus_q),
    .expected_limit(expected_limit_q),
    .expected_plus_limit(expected_plus_limit_q),
    .expected_forced(expected_forced_q),
    .expected_slot(expected_slot_q),
    .read_address(read_address_q),
    .expected_slots(expected_slots_q),
    .end_known(window.end_valid),
    .end_sequence(window.end_sequence),
    .write_address(write_address_q),
    .write_slots(write_slots_q),
    .write_at_expected(write_at_expected_q),
    .write_entry(write_entry_q),
    .search_idle(u_jump.search_left_q == '0),
    .jump_beat(jump_bus.jump_beat),
    .jump_base(jump_bus.jump_base),
    .jump_beat_span(u_jump.jump_span),
    .tail_valid(jump_bus.tail_valid),
    .tail_start(jump_bus.tail_start),
    .tail_left(u_jump.tail_left_q),
    .beat_valid(beat_valid_q),
    .beat_kind(beat_kind_q),
    .beat_sequence(beat_sequence_q),
    .beat_count(beat_count_q),
    .beat_from_ram(beat_from_ram_q),
    .beat_stage_entry(beat_entry),
    .ram_read(drain == DRAIN_READ && !landing_at_expected)
);
