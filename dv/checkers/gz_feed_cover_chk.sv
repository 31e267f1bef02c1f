// Feed handler cover points

module gz_feed_cover_chk #(
    parameter int WINDOW = gz_feed_pkg::WINDOW,
    localparam int INPUTS = gz_feed_pkg::NUM_INPUTS,
    localparam int SLOT_W = $clog2(WINDOW),
    localparam int VERDICT_W = $bits(gz_feed_pkg::verdict_e),
    localparam int KIND_W = $bits(gz_feed_pkg::event_kind_e)
) (
    input logic clk,
    input logic rst_n,

    // Frame inputs
    input logic [INPUTS-1:0] input_tvalid,
    input logic [INPUTS-1:0] input_tready,
    input logic [INPUTS-1:0] input_tlast,

    // Request and egress ports
    input logic m_request_tvalid,
    input logic m_request_tready,
    input logic m_request_tlast,
    input logic m_egress_tvalid,
    input logic m_egress_tready,

    // Control port
    input logic s_axil_awvalid,
    input logic s_axil_wvalid,
    input logic s_axil_arvalid,
    input logic irq,

    // Input events
    input logic [INPUTS-1:0] frame_done,
    input logic [INPUTS-1:0][VERDICT_W-1:0] verdict,
    input logic [INPUTS-1:0] no_room,
    input logic [INPUTS-1:0] malformed,
    input logic [INPUTS-1:0] skipped,

    // Stream heads
    input logic [INPUTS-1:0] stream_valid,
    input logic [INPUTS-1:0] stream_ready,
    input logic [INPUTS-1:0][KIND_W-1:0] stream_kind,
    input logic [INPUTS-1:0][gz_feed_pkg::SEQ_W-1:0] stream_sequence
);

  import gz_feed_pkg::*;

  // The unit interfaces and the control unit are read by name from
  // gz_feed_top, so a renamed signal shows up as an elaboration error here.

  // Cycle count and reset history
  // The count starts from its declared value, which random start state does
  // not touch, so nothing is taken from the first cycles of a run.
  int unsigned cycles = 0;
  logic reset_before;
  logic armed;
  logic first_cycle;

  assign armed = cycles > 2;
  assign first_cycle = armed && rst_n && reset_before;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    reset_before <= !rst_n;
  end

  // Feed state seen at the interfaces
  logic enable;
  logic enable_before;
  logic recovery_enable;
  logic started;
  logic started_before;
  seq_t expected;
  seq_t expected_before;
  seq_t expected_next;
  seq_t highest;
  logic holds_expected;
  logic egress_stalled;

  assign enable = config_bus.settings.enable;
  assign recovery_enable = config_bus.settings.recovery_enable;
  assign started = window_bus.started;
  assign expected = window_bus.expected;
  assign expected_next = window_bus.expected_next;
  assign highest = status_bus.highest;
  assign holds_expected = window_bus.present[expected[SLOT_W-1:0]];
  assign egress_stalled = m_egress_tvalid && !m_egress_tready;

  always_ff @(posedge clk) begin
    enable_before <= enable;
    started_before <= started;
    expected_before <= expected;
  end

  // Resets and first cycles
  logic [INPUTS-1:0] inside_frame;

  // Follow each input's frames at the port
  always_ff @(posedge clk) begin
    for (int source = 0; source < INPUTS; source++) begin
      if (input_tvalid[source] && input_tready[source]) begin
        inside_frame[source] <= !input_tlast[source];
      end
    end
    if (!armed) inside_frame <= '0;
  end

  cp_reset_mid_frame :
  cover property (@(posedge clk) armed && !rst_n && !reset_before && (inside_frame != '0));

  cp_first_cycle_frame : cover property (@(posedge clk) first_cycle && (input_tvalid != '0));

  cp_first_cycle_axil_write :
  cover property (@(posedge clk) first_cycle && (s_axil_awvalid || s_axil_wvalid));

  cp_first_cycle_axil_read : cover property (@(posedge clk) first_cycle && s_axil_arvalid);

  // Frame verdicts, with NO_ROOM for a good frame that was not admitted
  localparam int OUTCOME_NO_ROOM = 2 ** VERDICT_W;

  covergroup cg_verdict with function sample(int source, int outcome);
    cp_verdict_a : coverpoint outcome iff (source == int'(INPUT_A)) {
      bins GOOD = {VERDICT_GOOD};
      bins MAC_ERROR = {VERDICT_MAC_ERROR};
      bins LENGTH = {VERDICT_LENGTH};
      bins VERSION = {VERDICT_VERSION};
      bins HEADER_CHECKSUM = {VERDICT_HEADER_CHECKSUM};
      bins FRAGMENT = {VERDICT_FRAGMENT};
      bins PROTOCOL = {VERDICT_PROTOCOL};
      bins ADDRESS = {VERDICT_ADDRESS};
      bins PORT = {VERDICT_PORT};
      bins UDP_LENGTH = {VERDICT_UDP_LENGTH};
      bins UDP_CHECKSUM = {VERDICT_UDP_CHECKSUM};
      bins SHORT = {VERDICT_SHORT};
      bins SESSION = {VERDICT_SESSION};
      bins DISABLED = {VERDICT_DISABLED};
      bins NO_ROOM = {OUTCOME_NO_ROOM};
    }
    cp_verdict_b : coverpoint outcome iff (source == int'(INPUT_B)) {
      bins GOOD = {VERDICT_GOOD};
      bins MAC_ERROR = {VERDICT_MAC_ERROR};
      bins LENGTH = {VERDICT_LENGTH};
      bins VERSION = {VERDICT_VERSION};
      bins HEADER_CHECKSUM = {VERDICT_HEADER_CHECKSUM};
      bins FRAGMENT = {VERDICT_FRAGMENT};
      bins PROTOCOL = {VERDICT_PROTOCOL};
      bins ADDRESS = {VERDICT_ADDRESS};
      bins PORT = {VERDICT_PORT};
      bins UDP_LENGTH = {VERDICT_UDP_LENGTH};
      bins UDP_CHECKSUM = {VERDICT_UDP_CHECKSUM};
      bins SHORT = {VERDICT_SHORT};
      bins SESSION = {VERDICT_SESSION};
      bins DISABLED = {VERDICT_DISABLED};
      bins NO_ROOM = {OUTCOME_NO_ROOM};
    }
    cp_verdict_recovery : coverpoint outcome iff (source == int'(INPUT_RECOVERY)) {
      bins GOOD = {VERDICT_GOOD};
      bins MAC_ERROR = {VERDICT_MAC_ERROR};
      bins LENGTH = {VERDICT_LENGTH};
      bins VERSION = {VERDICT_VERSION};
      bins HEADER_CHECKSUM = {VERDICT_HEADER_CHECKSUM};
      bins FRAGMENT = {VERDICT_FRAGMENT};
      bins PROTOCOL = {VERDICT_PROTOCOL};
      bins ADDRESS = {VERDICT_ADDRESS};
      bins PORT = {VERDICT_PORT};
      bins UDP_LENGTH = {VERDICT_UDP_LENGTH};
      bins UDP_CHECKSUM = {VERDICT_UDP_CHECKSUM};
      bins SHORT = {VERDICT_SHORT};
      bins SESSION = {VERDICT_SESSION};
      bins DISABLED = {VERDICT_DISABLED};
      bins NO_ROOM = {OUTCOME_NO_ROOM};
    }
  endgroup

  cg_verdict verdicts = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int source = 0; source < INPUTS; source++) begin
        if (frame_done[source] && verdict[source] == VERDICT_GOOD && no_room[source]) begin
          verdicts.sample(source, OUTCOME_NO_ROOM);
        end else if (frame_done[source]) begin
          verdicts.sample(source, int'(verdict[source]));
        end
      end
    end
  end

  // Each cover point is disabled on the sampled rst_n. The current value,
  // which disable iff reads, is already high at the edge that ends a reset
  // and would let that edge count the reset cycle.

  // Packets
  cp_malformed : cover property (@(posedge clk) disable iff (!$sampled(rst_n)) malformed != '0);

  cp_skipped : cover property (@(posedge clk) disable iff (!$sampled(rst_n)) skipped != '0);

  cp_skip_after_end :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      status_bus.ended && (skipped != '0));

  // Stream heads by kind and input
  logic [INPUTS-1:0] head_message;
  logic [INPUTS-1:0] head_heartbeat;
  logic [INPUTS-1:0] head_end;
  logic [INPUTS-1:0] taken;
  logic [INPUTS-1:0] duplicate;

  for (genvar source = 0; source < INPUTS; source++) begin : g_head
    assign head_message[source] = stream_valid[source]
        && (event_kind_e'(stream_kind[source]) == EVENT_MESSAGE);
    assign head_heartbeat[source] = stream_valid[source] && stream_ready[source]
        && (event_kind_e'(stream_kind[source]) == EVENT_HEARTBEAT);
    assign head_end[source] = stream_valid[source] && stream_ready[source]
        && (event_kind_e'(stream_kind[source]) == EVENT_END_OF_SESSION);
  end

  assign taken = status_bus.taken;
  assign duplicate = status_bus.duplicate;

  // Arbitration by input
  covergroup cg_arbiter with function sample(int source, bit dropped);
    cp_taken : coverpoint source iff (!dropped) {
      bins A = {INPUT_A};
      bins B = {INPUT_B};
      bins RECOVERY = {INPUT_RECOVERY};
    }
    cp_duplicate : coverpoint source iff (dropped) {
      bins A = {INPUT_A};
      bins B = {INPUT_B};
      bins RECOVERY = {INPUT_RECOVERY};
    }
  endgroup

  cg_arbiter arbiter = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int source = 0; source < INPUTS; source++) begin
        if (taken[source]) arbiter.sample(source, 1'b0);
        if (duplicate[source]) arbiter.sample(source, 1'b1);
      end
    end
  end

  // One message at two heads in one cycle
  logic ab_same;
  logic [1:0] line_recovery_same;

  assign ab_same = head_message[INPUT_A] && head_message[INPUT_B]
      && (stream_sequence[INPUT_A] == stream_sequence[INPUT_B]);

  for (genvar line = 0; line < 2; line++) begin : g_line_recovery
    assign line_recovery_same[line] = head_message[line] && head_message[INPUT_RECOVERY]
        && (stream_sequence[line] == stream_sequence[INPUT_RECOVERY])
        && taken[line] && duplicate[INPUT_RECOVERY];
  end

  cp_ab_same_message : cover property (@(posedge clk) disable iff (!$sampled(rst_n)) ab_same);

  cp_ab_duplicate_same_cycle :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      ab_same && taken[INPUT_A] && duplicate[INPUT_B]);

  cp_line_recovery_same_message :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) line_recovery_same != '0);

  // Duplicates below E' and inside the window
  logic [INPUTS-1:0] duplicate_behind;
  logic [INPUTS-1:0] duplicate_held;

  for (genvar source = 0; source < INPUTS; source++) begin : g_duplicate
    assign duplicate_behind[source] = duplicate[source] && head_message[source]
        && (stream_sequence[source] < expected_next);
    assign duplicate_held[source] = duplicate[source] && head_message[source]
        && (stream_sequence[source] >= expected_next)
        && (stream_sequence[source] - expected_next < seq_t'(WINDOW));
  end

  cp_duplicate_behind : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      duplicate_behind != '0);

  cp_duplicate_in_window :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) duplicate_held != '0);

  // Keep the end of the last gap beat
  logic push;
  egress_beat_t beat;
  logic gap_push;
  logic message_push;
  logic end_push;
  logic last_gap_valid;
  seq_t last_gap_end;

  assign push = egress_bus.push;
  assign beat = egress_bus.beat;
  assign gap_push = push && (beat.user.kind == BEAT_GAP);
  assign message_push = push && (beat.user.kind == BEAT_MESSAGE);
  assign end_push = push && (beat.user.kind == BEAT_END_OF_SESSION);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_gap_valid <= 1'b0;
    end else if (gap_push) begin
      last_gap_valid <= 1'b1;
      last_gap_end   <= beat.user.sequence_number + seq_t'(beat.user.count);
    end
  end

  // An answer after its range was declared lost
  // An answer wholly below E is skipped by the splitter and never reaches the
  // arbiter, so the skip counts here as well as a message dropped below E'.
  cp_answer_after_loss :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      last_gap_valid && (skipped[INPUT_RECOVERY] || duplicate_behind[INPUT_RECOVERY]));

  // Record the end number from the first end of session on a line
  logic end_known;
  seq_t end_number;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      end_known <= 1'b0;
    end else if (!end_known && (head_end[INPUT_A] || head_end[INPUT_B])) begin
      end_known  <= 1'b1;
      end_number <= head_end[INPUT_A] ? stream_sequence[INPUT_A] : stream_sequence[INPUT_B];
    end
  end

  logic [INPUTS-1:0] past_end;

  for (genvar source = 0; source < INPUTS; source++) begin : g_past_end
    assign past_end[source] = end_known && duplicate[source] && head_message[source]
        && (stream_sequence[source] >= end_number);
  end

  cp_duplicate_past_end : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      past_end != '0);

  // An end of session below H moves the end number up to H
  cp_end_raised :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      end_push && end_known && (beat.user.sequence_number != end_number));

  // Start
  logic started_now;
  logic both_heads_before;
  logic b_lower_before;

  assign started_now = started && !started_before && (config_bus.settings.start_sequence == '0);

  always_ff @(posedge clk) begin
    both_heads_before <= stream_valid[INPUT_A] && stream_valid[INPUT_B];
    b_lower_before <= stream_valid[INPUT_A] && stream_valid[INPUT_B]
        && (stream_sequence[INPUT_B] < stream_sequence[INPUT_A]);
  end

  cp_start_from_start_seq :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      started && !started_before && (config_bus.settings.start_sequence != '0));

  cp_start_both_lines :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) started_now && both_heads_before);

  cp_start_b_lower :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) started_now && b_lower_before);

  cp_recovery_before_start :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      enable && !started && stream_valid[INPUT_RECOVERY] && stream_ready[INPUT_RECOVERY]);

  // Takes straight to the drain and into the window
  logic take;
  seq_t take_sequence;

  assign take = window_bus.take_valid;
  assign take_sequence = window_bus.take_sequence;

  // A message taken at E while E stays put can leave as the very next beat
  // only by the bypass, because a write and read of the reorder RAM take longer.
  logic bypass_watch;
  seq_t bypass_sequence;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_watch <= 1'b0;
    end else begin
      bypass_watch <= take && (take_sequence == expected) && (expected_next == expected);
    end
    bypass_sequence <= take_sequence;
  end

  cp_in_order_bypass :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      bypass_watch && message_push && (beat.user.sequence_number == bypass_sequence));

  cp_take_into_window :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      take && (take_sequence > expected_next));

  // Window and drain
  localparam int BACKLOG_RUN = 16;
  localparam int RUN_W = $clog2(BACKLOG_RUN + 1);

  logic [RUN_W-1:0] backlog_run;

  // Count consecutive beats pushed while the window holds more
  always_ff @(posedge clk) begin
    if (!rst_n || !push || (status_bus.occupancy == '0)) begin
      backlog_run <= '0;
    end else if (backlog_run != RUN_W'(BACKLOG_RUN)) begin
      backlog_run <= backlog_run + 1'b1;
    end
  end

  cp_window_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      int'(status_bus.occupancy) >= WINDOW - 1);

  cp_backlog_drain :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) backlog_run == RUN_W'(BACKLOG_RUN));

  // Beats between the window and the port
  // The count follows pushes and departures, so it does not depend on how
  // the egress unit stores them.
  localparam int HELD_W = $clog2(EGRESS_DEPTH + 8);

  logic [HELD_W-1:0] egress_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_held <= '0;
    end else begin
      egress_held <= egress_held + HELD_W'(push) - HELD_W'(m_egress_tvalid && m_egress_tready);
    end
  end

  cp_egress_full_backpressure :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      egress_stalled && (egress_held >= HELD_W'(EGRESS_DEPTH)));

  cp_backpressure_no_room :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      egress_stalled && ((frame_done & no_room) != '0));

  // Gap beats
  logic max_gap_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_gap_before <= 1'b0;
    end else if (push) begin
      max_gap_before <= gap_push && (beat.user.count == '1);
    end
  end

  cp_gap_beat : cover property (@(posedge clk) disable iff (!$sampled(rst_n)) gap_push);

  cp_gap_split :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      gap_push && max_gap_before && (beat.user.sequence_number == last_gap_end));

  cp_end_of_session_beat : cover property (@(posedge clk) disable iff (!$sampled(rst_n)) end_push);

  // Losses
  logic loss_valid;
  logic loss_done;
  logic loss_gap_seen;
  logic loss_take_valid;
  seq_t loss_take_sequence;
  logic empty_watch;
  seq_t empty_expected;

  assign loss_valid = loss_bus.loss_valid;
  assign loss_done  = loss_bus.loss_valid && loss_bus.loss_ready;

  // Follow each loss from its request to its gap beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loss_gap_seen   <= 1'b0;
      loss_take_valid <= 1'b0;
      empty_watch     <= 1'b0;
    end else begin
      if (!loss_valid) begin
        loss_gap_seen <= 1'b0;
      end else if (gap_push) begin
        loss_gap_seen <= 1'b1;
      end
      if (take && (loss_valid || loss_take_valid)
          && (!loss_take_valid || take_sequence < loss_take_sequence)) begin
        loss_take_valid <= 1'b1;
        loss_take_sequence <= take_sequence;
      end else if (push && !loss_valid) begin
        loss_take_valid <= 1'b0;
      end
      if (loss_done && !loss_gap_seen && !gap_push) begin
        empty_watch <= 1'b1;
        empty_expected <= expected;
      end else if (push) begin
        empty_watch <= 1'b0;
      end
    end
  end

  cp_loss_shortened :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      gap_push && loss_take_valid
      && (beat.user.sequence_number + seq_t'(beat.user.count) == loss_take_sequence));

  // A message head that arrives in the commit cycle of a loss cancels it
  cp_loss_cancelled :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      loss_valid && u_window.running && u_window.u_jump.commit_due && window_bus.head_arrived);

  // An empty loss is one after which E is delivered as a message
  cp_empty_loss :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      empty_watch && message_push && (beat.user.sequence_number == empty_expected));

  // Forced losses of a message held beyond the window
  logic held_valid;
  logic [1:0] forced_run;

  assign held_valid = loss_bus.held_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || !held_valid) begin
      forced_run <= '0;
    end else if (status_bus.gap_beat && status_bus.gap_forced && forced_run != '1) begin
      forced_run <= forced_run + 1'b1;
    end
  end

  cp_held_beyond_window : cover property (@(posedge clk) disable iff (!$sampled(rst_n)) held_valid);

  cp_held_egress_stalled :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      held_valid && egress_stalled && holds_expected);

  cp_forced_loss :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      status_bus.gap_beat && status_bus.gap_forced);

  cp_forced_repeat : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      forced_run == 2'd2);

  // Gap recovery
  logic outstanding;
  logic outstanding_before;
  logic decided;
  logic frame_started;
  logic [RETRY_W:0] repeats;
  logic [RETRY_W:0] repeats_before_move;
  logic fill;
  logic [1:0] fill_recent;
  logic [1:0] decided_recent;

  assign outstanding = status_bus.request_outstanding;
  assign decided = outstanding && !outstanding_before;
  assign fill = take && (take_sequence == expected) && loss_bus.stall
      && (window_bus.take_entry.source != INPUT_RECOVERY);

  // Note whether the frame of the current request has started
  always_ff @(posedge clk) begin
    outstanding_before <= outstanding;
    if (!rst_n || decided || status_bus.repeat_sent) begin
      frame_started <= 1'b0;
    end else if (status_bus.request_sent) begin
      frame_started <= 1'b1;
    end
  end

  // Count repeats since E last moved
  // The count before the last move is kept too, because the gap beat of a
  // loss can leave after the jump that moved E.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repeats <= '0;
      repeats_before_move <= '0;
    end else if (expected != expected_before) begin
      repeats <= '0;
      repeats_before_move <= repeats;
    end else if (status_bus.repeat_sent && (repeats != '1)) begin
      repeats <= repeats + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_recent <= '0;
      decided_recent <= '0;
    end else begin
      fill_recent <= {fill_recent[0], fill};
      decided_recent <= {decided_recent[0], decided};
    end
  end

  cp_gap_opened : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      status_bus.gap_opened);

  cp_gap_filled : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      status_bus.gap_filled);

  cp_request_sent : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      status_bus.request_sent);

  cp_request_port_held :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_request_tvalid && !m_request_tready);

  // A line fills the hole within two cycles of the decision to request it
  cp_fill_at_request :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      (fill && (decided || decided_recent != '0)) || (decided && fill_recent != '0));

  cp_request_repeat :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      status_bus.repeat_sent && frame_started);

  cp_request_withdrawn :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      status_bus.repeat_sent && !frame_started);

  cp_loss_after_retries :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      status_bus.gap_beat && !status_bus.gap_forced && recovery_enable
      && (config_bus.settings.retry_limit != '0)
      && ((repeats >= {1'b0, config_bus.settings.retry_limit})
          || (repeats_before_move >= {1'b0, config_bus.settings.retry_limit})));

  cp_loss_without_request :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      status_bus.gap_beat && !status_bus.gap_forced
      && (!recovery_enable || (config_bus.settings.retry_limit == '0)));

  // A heartbeat above H and the stall it opens
  logic heartbeat_raise;
  logic raised_by_heartbeat;

  assign heartbeat_raise = (head_heartbeat[INPUT_A] && (stream_sequence[INPUT_A] > highest))
      || (head_heartbeat[INPUT_B] && (stream_sequence[INPUT_B] > highest));

  always_ff @(posedge clk) begin
    if (!rst_n || (taken != '0)) begin
      raised_by_heartbeat <= 1'b0;
    end else if (heartbeat_raise) begin
      raised_by_heartbeat <= 1'b1;
    end
  end

  cp_heartbeat_above_highest : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      heartbeat_raise);

  cp_stall_after_heartbeat :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      status_bus.gap_opened && raised_by_heartbeat);

  // End of session while a gap is pending
  logic end_with_gap;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      end_with_gap <= 1'b0;
    end else if ((head_end[INPUT_A] || head_end[INPUT_B]) && loss_bus.stall) begin
      end_with_gap <= 1'b1;
    end
  end

  cp_end_with_gap : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      end_push && end_with_gap);

  // Enable and disable
  logic enabled_once;
  logic request_inside;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled_once <= 1'b0;
    end else if (enable) begin
      enabled_once <= 1'b1;
    end
  end

  // Follow the request frame at its port
  // A frame whose first beat is offered counts as started too, because its
  // TVALID cannot be taken back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_inside <= 1'b0;
    end else if (m_request_tvalid && m_request_tready) begin
      request_inside <= !m_request_tlast;
    end
  end

  cp_disable : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      enable_before && !enable);

  cp_enable_again :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      !enable_before && enable && enabled_once);

  cp_disable_with_request :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      enable_before && !enable && outstanding);

  cp_disable_mid_request_frame :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      enable_before && !enable && (request_inside || m_request_tvalid));

  // Control port
  cp_refused_write :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      u_csr.write_valid && u_csr.write_refused && u_csr.write_locked && enable);

  cp_refused_max_request :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      u_csr.write_valid && u_csr.write_refused && !u_csr.write_locked);

  cp_write_read_only :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      u_csr.write_valid && !u_csr.write_writable);

  cp_w1c_meets_event :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      (u_csr.interrupt_clear & u_csr.interrupt_set) != '0);

  cp_clear_meets_event :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      u_csr.u_counters.clear
      && ((u_csr.u_counters.input_event != '0) || (u_csr.u_counters.feed_event != '0)));

  // Interrupt sources
  covergroup cg_interrupt with function sample(int source);
    cp_interrupt : coverpoint source {
      bins LINE_A_DOWN = {INTERRUPT_LINE_A_DOWN};
      bins LINE_B_DOWN = {INTERRUPT_LINE_B_DOWN};
      bins GAP_LOST = {INTERRUPT_GAP_LOST};
      bins END_OF_SESSION = {INTERRUPT_END_OF_SESSION};
      bins REFUSED_WRITE = {INTERRUPT_REFUSED_WRITE};
    }
  endgroup

  cg_interrupt interrupts = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int source = 0; source < NUM_INTERRUPTS; source++) begin
        if (u_csr.interrupt_set[source]) interrupts.sample(source);
      end
    end
  end

  cp_irq : cover property (@(posedge clk) disable iff (!$sampled(rst_n)) irq);

endmodule

bind gz_feed_top gz_feed_cover_chk #(
    .WINDOW(WINDOW)
) u_gz_feed_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .input_tvalid(input_tvalid),
    .input_tready(input_tready),
    .input_tlast(input_tlast),
    .m_request_tvalid(m_request_tvalid),
    .m_request_tready(m_request_tready),
    .m_request_tlast(m_request_tlast),
    .m_egress_tvalid(m_egress_tvalid),
    .m_egress_tready(m_egress_tready),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_arvalid(s_axil_arvalid),
    .irq(irq),
    .frame_done({
      input_events[2].frame_done, input_events[1].frame_done, input_events[0].frame_done
    }),
    .verdict({input_events[2].verdict, input_events[1].verdict, input_events[0].verdict}),
    .no_room({input_events[2].no_room, input_events[1].no_room, input_events[0].no_room}),
    .malformed({input_events[2].malformed, input_events[1].malformed, input_events[0].malformed}),
    .skipped({input_events[2].skipped, input_events[1].skipped, input_events[0].skipped}),
    .stream_valid({stream_bus[2].valid, stream_bus[1].valid, stream_bus[0].valid}),
    .stream_ready({stream_bus[2].ready, stream_bus[1].ready, stream_bus[0].ready}),
    .stream_kind({stream_bus[2].head.kind, stream_bus[1].head.kind, stream_bus[0].head.kind}),
    .stream_sequence({
      stream_bus[2].head.sequence_number,
      stream_bus[1].head.sequence_number,
      stream_bus[0].head.sequence_number
    })
);
