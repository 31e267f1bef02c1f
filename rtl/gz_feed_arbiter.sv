// Stream arbiter

module gz_feed_arbiter #(
    parameter int WINDOW = gz_feed_pkg::WINDOW
) (
    input logic clk,
    input logic rst_n,

    // Units
    gz_feed_config_if.user config_bus,
    gz_feed_stream_if.arbiter line_a,
    gz_feed_stream_if.arbiter line_b,
    gz_feed_stream_if.arbiter recovery,
    gz_feed_window_if.arbiter window,
    gz_feed_loss_if.arbiter loss,
    gz_feed_status_if.arbiter status
);
  import gz_feed_pkg::*;

  localparam int SLOT_W = $clog2(WINDOW);
  localparam int FORCED_ROOM = (WINDOW / 2 > 1) ? WINDOW / 2 : 1;
  localparam int FORCED_LESS = FORCED_ROOM - 1;
  localparam seq_t FORCED_BACK = seq_t'(FORCED_LESS);

  typedef logic [SLOT_W-1:0] slot_t;

  logic enable;
  logic live;
  logic active;
  logic advance;

  // Stream heads by input number
  logic [NUM_INPUTS-1:0] head_valid;
  logic [NUM_INPUTS-1:0] head_ready;
  stream_event_t head[NUM_INPUTS];
  seq_t number[NUM_INPUTS];
  seq_t number_plus[NUM_INPUTS];

  // Feed numbers
  seq_t highest_q;
  seq_t highest_next;
  logic end_known_q;
  seq_t end_sequence_q;
  logic held_valid_q;
  seq_t held_sequence_q;
  logic started_q;
  logic ended_q;
  seq_t expected_q;

  // Head compares against registered values
  logic [NUM_INPUTS-1:0] message_kind;
  logic [NUM_INPUTS-1:0] message_head;
  logic [NUM_INPUTS-1:0] below_expected;
  logic [NUM_INPUTS-1:0] below_plus;
  logic [NUM_INPUTS-1:0] below_limit;
  logic [NUM_INPUTS-1:0] below_plus_limit;
  logic [NUM_INPUTS-1:0] at_expected;
  logic [NUM_INPUTS-1:0] slot_at_expected;
  logic [NUM_INPUTS-1:0] at_plus;
  logic [NUM_INPUTS-1:0] slot_present;
  logic [NUM_INPUTS-1:0] raises_highest;
  logic [NUM_INPUTS-1:0][NUM_INPUTS-1:0] same;
  logic [NUM_INPUTS-1:0][NUM_INPUTS-1:0] not_above;
  logic [NUM_INPUTS-1:0][NUM_INPUTS-1:0] raise_not_below;
  logic [NUM_INPUTS-1:0][WINDOW-1:0] slot_decode;
  seq_t raise_value[NUM_INPUTS];

  // Head classification
  logic [NUM_INPUTS-1:0] message;
  logic [NUM_INPUTS-1:0] marker;
  logic [NUM_INPUTS-1:0] below;
  logic [NUM_INPUTS-1:0] in_range;
  logic [NUM_INPUTS-1:0] occupied;
  logic [NUM_INPUTS-1:0] past_end;
  logic [NUM_INPUTS-1:0] stale;
  logic [NUM_INPUTS-1:0] candidate;
  logic [NUM_INPUTS-1:0] beyond;
  logic [NUM_INPUTS-1:0] taken;
  logic [NUM_INPUTS-1:0] duplicate;
  logic [NUM_INPUTS-1:0] held;
  logic [NUM_INPUTS-1:0] copy_of_take;
  slot_t slot[NUM_INPUTS];

  // Take choice
  logic a_below_b;
  logic a_below_r;
  logic b_below_r;
  logic take_valid;
  input_e take_source;
  seq_t take_sequence;
  entry_t take_entry;
  logic [WINDOW-1:0] take_slots;

  // Loss limits of the heads
  logic [NUM_INPUTS-1:0] waiting;
  logic [NUM_INPUTS-1:0] waiting_q;
  logic [NUM_INPUTS-1:0] kept_q;
  seq_t [NUM_INPUTS-1:0] bound_q;
  seq_t [NUM_INPUTS-1:0] distance_q;
  logic head_at_expected;
  logic head_arrived;

  // Start and markers
  logic start_valid;
  seq_t start_sequence;
  logic end_arriving;
  logic end_seen;
  seq_t end_seen_sequence;
  logic [NUM_INPUTS-1:0] raising;
  logic [NUM_INPUTS-1:0] raise_pick;
  logic [NUM_INPUTS-1:0] held_pick;
  logic held_any;
  seq_t held_lowest;

  assign enable = config_bus.settings.enable;
  assign live = enable && window.started;
  assign active = live && !window.hold;
  assign advance = window.present_clear;

  assign head_valid[INPUT_A] = line_a.valid;
  assign head_valid[INPUT_B] = line_b.valid;
  assign head_valid[INPUT_RECOVERY] = recovery.valid;
  assign head[INPUT_A] = line_a.head;
  assign head[INPUT_B] = line_b.head;
  assign head[INPUT_RECOVERY] = recovery.head;
  assign line_a.ready = head_ready[INPUT_A];
  assign line_b.ready = head_ready[INPUT_B];
  assign recovery.ready = head_ready[INPUT_RECOVERY];

  // Compare each head with the registered E, E + 1 and window ends
  // Every compare here starts from registers, so that only the drain's
  // one-bit advance selects between them late in the cycle.
  always_comb begin
    for (int index = 0; index < NUM_INPUTS; index++) begin
      number[index] = head[index].sequence_number;
      number_plus[index] = number[index] + 1'b1;
      slot[index] = number[index][SLOT_W-1:0];
      message_kind[index] = head[index].kind == EVENT_MESSAGE;
      message_head[index] = head_valid[index] && message_kind[index];
      below_expected[index] = sequence_below(number[index], window.expected);
      below_plus[index] = sequence_below(number[index], window.expected_plus);
      below_limit[index] = sequence_below(number[index], window.expected_limit);
      below_plus_limit[index] = sequence_below(number[index], window.expected_plus_limit);
      at_expected[index] = number[index] == window.expected;
      at_plus[index] = number[index] == window.expected_plus;
      past_end[index] = end_known_q && !sequence_below(number[index], end_sequence_q);
      slot_at_expected[index] = window.expected_slots[slot[index]];
      slot_present[index] = window.present_landing[slot[index]];
      slot_decode[index] = '0;
      slot_decode[index][slot[index]] = 1'b1;
      raise_value[index] = (head[index].kind == EVENT_MESSAGE) ? number_plus[index] : number[index];
      raises_highest[index] = sequence_below(highest_q, raise_value[index]);
    end
  end

  // Compare the heads with each other
  always_comb begin
    for (int index = 0; index < NUM_INPUTS; index++) begin
      for (int other = 0; other < NUM_INPUTS; other++) begin
        same[index][other] = number[index] == number[other];
        not_above[index][other] = !sequence_below(number[other], number[index]);
        raise_not_below[index][other] = !sequence_below(raise_value[index], raise_value[other]);
      end
    end
  end

  // Take no message beside the first end of session
  // A message at or above its number is then dropped in the next cycle, by
  // the compare with the registered end number, so that no head-to-head
  // compare lies ahead of the take.
  assign end_arriving = !end_known_q && ((line_a.valid && line_a.head.kind == EVENT_END_OF_SESSION)
      || (line_b.valid && line_b.head.kind == EVENT_END_OF_SESSION));

  // Classify each head against the E of the next cycle
  // The bitmap seen here is the one after this cycle's drain read, with the
  // landing write set, so a slot freed by the read is free for E + WINDOW. A
  // landing write into the slot of E is E itself, which the read takes.
  always_comb begin
    for (int index = 0; index < NUM_INPUTS; index++) begin
      message[index] = active && message_head[index] && !end_arriving;
      marker[index] = active && head_valid[index] && head[index].kind != EVENT_MESSAGE;
      below[index] = advance ? below_plus[index] : below_expected[index];
      in_range[index] = advance ? below_plus_limit[index] : below_limit[index];
      occupied[index] = slot_present[index] && !(advance && slot_at_expected[index]);
      stale[index] = below[index] || (in_range[index] && occupied[index]) || past_end[index];
      candidate[index] = message[index] && !stale[index] && in_range[index];
      beyond[index] = message[index] && !stale[index] && !in_range[index];
    end
  end

  // Take the lowest candidate, ties to A, then B, then recovery
  assign a_below_b = not_above[INPUT_A][INPUT_B];
  assign a_below_r = not_above[INPUT_A][INPUT_RECOVERY];
  assign b_below_r = not_above[INPUT_B][INPUT_RECOVERY];

  always_comb begin
    taken = '0;
    if (candidate[INPUT_A] && (!candidate[INPUT_B] || a_below_b)
        && (!candidate[INPUT_RECOVERY] || a_below_r)) begin
      taken[INPUT_A] = 1'b1;
    end else if (candidate[INPUT_B] && (!candidate[INPUT_RECOVERY] || b_below_r)) begin
      taken[INPUT_B] = 1'b1;
    end else if (candidate[INPUT_RECOVERY]) begin
      taken[INPUT_RECOVERY] = 1'b1;
    end
  end

  always_comb begin
    take_valid  = |taken;
    take_source = INPUT_A;
    if (taken[INPUT_B]) begin
      take_source = INPUT_B;
    end else if (taken[INPUT_RECOVERY]) begin
      take_source = INPUT_RECOVERY;
    end
    take_sequence = '0;
    take_slots = '0;
    take_entry = '0;
    take_entry.source = take_source;
    for (int index = 0; index < NUM_INPUTS; index++) begin
      if (taken[index]) begin
        take_sequence = take_sequence | number[index];
        take_slots = take_slots | slot_decode[index];
        take_entry.receive_time = take_entry.receive_time | head[index].receive_time;
        take_entry.length = take_entry.length | head[index].length;
        take_entry.data = take_entry.data | head[index].data;
      end
    end
  end

  // Drop duplicates, including copies of the message taken
  always_comb begin
    for (int index = 0; index < NUM_INPUTS; index++) begin
      copy_of_take[index] = 1'b0;
      for (int other = 0; other < NUM_INPUTS; other++) begin
        if (other != index && taken[other] && same[index][other]) begin
          copy_of_take[index] = 1'b1;
        end
      end
      duplicate[index] = message[index] && (stale[index] || copy_of_take[index]);
      held[index] = beyond[index];
    end
  end

  // Accept, drop or hold each head
  always_comb begin
    for (int index = 0; index < NUM_INPUTS; index++) begin
      if (!rst_n) begin
        head_ready[index] = 1'b0;
      end else if (!enable) begin
        head_ready[index] = 1'b1;
      end else if (!window.started) begin
        head_ready[index] = index == int'(INPUT_RECOVERY);
      end else begin
        head_ready[index] = marker[index] || duplicate[index] || taken[index];
      end
    end
  end

  // Start from START_SEQ or the first event of line A or B
  // When both lines show their first event in one cycle, the lower number
  // starts the feed, so that neither line's first message is dropped.
  always_comb begin
    start_valid = 1'b0;
    start_sequence = config_bus.settings.start_sequence;
    if (enable && !window.started) begin
      if (config_bus.settings.start_sequence != '0) begin
        start_valid = 1'b1;
      end else if (line_a.valid && (!line_b.valid || a_below_b)) begin
        start_valid = 1'b1;
        start_sequence = line_a.head.sequence_number;
      end else if (line_b.valid) begin
        start_valid = 1'b1;
        start_sequence = line_b.head.sequence_number;
      end
    end
  end

  // Find the end of session on line A or B, ties to A
  // An end below H means that a line has shown numbers past it, so the end
  // moves up to H, which keeps every known number and lets E reach the end.
  always_comb begin
    end_seen = 1'b0;
    end_seen_sequence = '0;
    for (int index = int'(INPUT_B); index >= int'(INPUT_A); index--) begin
      if (marker[index] && !end_known_q && head[index].kind == EVENT_END_OF_SESSION) begin
        end_seen = 1'b1;
        end_seen_sequence = raises_highest[index] ? number[index] : highest_q;
      end
    end
  end

  // Raise H to the highest of the taken, held and marker values
  always_comb begin
    for (int index = 0; index < NUM_INPUTS; index++) begin
      raising[index] = raises_highest[index] && (taken[index] || held[index]
          || (marker[index] && !end_known_q && index != int'(INPUT_RECOVERY)));
    end
    for (int index = 0; index < NUM_INPUTS; index++) begin
      raise_pick[index] = raising[index];
      for (int other = 0; other < NUM_INPUTS; other++) begin
        if (other < index && raising[other] && raise_not_below[other][index]) begin
          raise_pick[index] = 1'b0;
        end
        if (other > index && raising[other] && !raise_not_below[index][other]) begin
          raise_pick[index] = 1'b0;
        end
      end
    end
    highest_next = (raising == '0) ? highest_q : '0;
    for (int index = 0; index < NUM_INPUTS; index++) begin
      if (raise_pick[index]) begin
        highest_next = highest_next | raise_value[index];
      end
    end
  end

  // Find the lowest held message
  always_comb begin
    for (int index = 0; index < NUM_INPUTS; index++) begin
      held_pick[index] = held[index];
      for (int other = 0; other < NUM_INPUTS; other++) begin
        if (other < index && held[other] && not_above[other][index]) begin
          held_pick[index] = 1'b0;
        end
        if (other > index && held[other] && !not_above[index][other]) begin
          held_pick[index] = 1'b0;
        end
      end
    end
    held_any = |held;
    held_lowest = '0;
    for (int index = 0; index < NUM_INPUTS; index++) begin
      if (held_pick[index]) begin
        held_lowest = held_lowest | number[index];
      end
    end
  end

  // Register the loss limit of every head, and which heads stay
  // A head beyond the window bounds a loss at n - WINDOW/2 + 1, any other
  // waiting head at n. The window uses the values of the cycle before its
  // commit, so a message head that was not there then holds the commit for
  // a cycle. No number is compared for it, which keeps it off the commit path.
  // An empty stream shows no message kind, so the arrival is found from the
  // kind without the valid, which reaches the arbiter too late to pass on to
  // the window in the same cycle.
  always_comb begin
    head_at_expected = 1'b0;
    head_arrived = 1'b0;
    for (int index = 0; index < NUM_INPUTS; index++) begin
      waiting[index] = live && message_head[index] && !below_expected[index] && !past_end[index];
      if (waiting[index] && at_expected[index]) begin
        head_at_expected = 1'b1;
      end
      if (live && message_kind[index] && !kept_q[index]) begin
        head_arrived = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < NUM_INPUTS; index++) begin
      if (below_limit[index]) begin
        bound_q[index] <= number[index];
        distance_q[index] <= subtract(number[index], window.expected);
      end else begin
        bound_q[index] <= number[index] - FORCED_BACK;
        distance_q[index] <= subtract(number[index], window.expected_forced);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
      kept_q <= '0;
    end else begin
      waiting_q <= waiting;
      kept_q <= head_valid;
    end
  end

  // Register the feed numbers
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      highest_q <= '0;
      end_known_q <= 1'b0;
      end_sequence_q <= '0;
      held_valid_q <= 1'b0;
      held_sequence_q <= '0;
    end else if (start_valid) begin
      highest_q <= start_sequence;
    end else if (window.started) begin
      highest_q <= highest_next;
      if (!window.hold) begin
        held_valid_q <= held_any;
        held_sequence_q <= held_lowest;
      end
      if (end_seen) begin
        end_known_q <= 1'b1;
        end_sequence_q <= end_seen_sequence;
      end
    end
  end

  // Register the position for the splitters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      ended_q <= 1'b0;
      expected_q <= '0;
    end else begin
      started_q <= window.started;
      ended_q <= window.ended;
      expected_q <= window.expected;
    end
  end

  // Window
  assign window.take_valid = take_valid;
  assign window.take_sequence = take_sequence;
  assign window.take_entry = take_entry;
  assign window.end_valid = end_known_q;
  assign window.end_sequence = end_sequence_q;
  assign window.highest = highest_q;
  assign window.start_valid = start_valid;
  assign window.start_sequence = start_sequence;
  assign window.take_at_expected = |(taken & at_expected);
  assign window.take_at_plus = |(taken & at_plus);
  assign window.take_slots = take_slots;
  assign window.head_at_expected = head_at_expected;
  assign window.head_arrived = head_arrived;
  assign window.head_waiting = waiting_q;
  assign window.head_bound = bound_q;
  assign window.head_distance = distance_q;

  // Recovery
  assign loss.highest = highest_q;
  assign loss.held_valid = held_valid_q;
  assign loss.held_sequence = held_sequence_q;

  // Splitters
  assign line_a.started = started_q;
  assign line_a.ended = ended_q;
  assign line_a.expected = expected_q;
  assign line_b.started = started_q;
  assign line_b.ended = ended_q;
  assign line_b.expected = expected_q;
  assign recovery.started = started_q;
  assign recovery.ended = ended_q;
  assign recovery.expected = expected_q;

  // Status
  assign status.taken = taken;
  assign status.duplicate = duplicate;
  assign status.highest = highest_q;

endmodule
