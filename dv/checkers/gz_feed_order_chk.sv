// Feed order checker

module gz_feed_order_chk #(
    parameter int WINDOW = gz_feed_pkg::WINDOW,
    parameter int SHADOW_DEPTH = 2 * WINDOW,
    parameter int DECISION_CYCLES = 3,
    parameter int LATE_START_CYCLES = 2,
    parameter int DRAIN_CYCLES = 5,
    parameter bit AT_PUSH = 1'b0,
    parameter bit SCAN_ALL = 1'b0,
    localparam int NUM_INPUTS = gz_feed_pkg::NUM_INPUTS
) (
    input logic clk,
    input logic rst_n,
    input gz_feed_pkg::stamp_t time_ns,

    // Settings
    input logic enable,
    input logic recovery_enable,
    input gz_feed_pkg::seq_t start_sequence,
    input gz_feed_pkg::timer_t ab_wait,
    input gz_feed_pkg::timer_t request_timeout,
    input logic [gz_feed_pkg::RETRY_W-1:0] retry_limit,

    // Stream heads and the arbiter's choice
    input logic [NUM_INPUTS-1:0] head_valid,
    input gz_feed_pkg::stream_event_t [NUM_INPUTS-1:0] head,
    input logic [NUM_INPUTS-1:0] taken,

    // Feed position
    input logic started,
    input gz_feed_pkg::seq_t expected,
    input logic stall,
    input logic loss_valid,
    input logic push,

    // Egress port
    input logic egress_tvalid,
    input logic egress_tready,
    input gz_feed_pkg::message_data_t egress_tdata,
    input logic [gz_feed_pkg::EGRESS_KEEP_W-1:0] egress_tkeep,
    input gz_feed_pkg::egress_user_t egress_tuser,

    // Number followed when the shadow has one entry
    input gz_feed_pkg::seq_t watch_sequence,

    // Window state that holds taken numbers
    input logic write_valid,
    input gz_feed_pkg::seq_t write_sequence,
    input gz_feed_pkg::entry_t write_entry,
    input logic [WINDOW-1:0] present,
    input logic beat_valid,
    input gz_feed_pkg::beat_kind_e beat_kind,
    input gz_feed_pkg::seq_t beat_sequence,
    input gz_feed_pkg::entry_t beat_entry,

    // Jump of E over a lost range, and the end number once known
    input logic jump,
    input gz_feed_pkg::seq_t jump_target,
    input logic end_known,
    input gz_feed_pkg::seq_t end_sequence
);

  import gz_feed_pkg::*;

  localparam int SLOT_W = (SHADOW_DEPTH > 1) ? $clog2(SHADOW_DEPTH) : 1;
  localparam int FLIGHT_W = 6;
  localparam int OVER_W = 16;

  typedef struct packed {
    logic valid;
    seq_t sequence_number;
    input_e source;
    stamp_t receive_time;
    length_t length;
    message_data_t data;
  } copy_t;

  logic handshake;
  egress_user_t beat;

  assign handshake = egress_tvalid && egress_tready;
  assign beat = egress_tuser;

  // Mark the beats of an earlier feed still in the egress FIFO
  // The first beat of each feed is due once the beats queued before its
  // start have left, because the FIFO keeps them after a disable.
  logic started_before;
  logic fresh;
  seq_t start_number;
  logic [FLIGHT_W-1:0] in_flight;
  logic [FLIGHT_W-1:0] earlier_beats;
  logic earlier_beat;
  logic ended;
  seq_t next_sequence;

  assign earlier_beat = handshake && (earlier_beats != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_before <= 1'b0;
      fresh <= 1'b0;
      start_number <= '0;
      in_flight <= '0;
      earlier_beats <= '0;
      ended <= 1'b0;
      next_sequence <= '0;
    end else begin
      started_before <= started;
      in_flight <= in_flight + FLIGHT_W'(push) - FLIGHT_W'(handshake);
      if (started && !started_before) begin
        fresh <= 1'b1;
        start_number <= (start_sequence != '0) ? start_sequence : expected;
        earlier_beats <= in_flight - FLIGHT_W'(handshake);
      end else if (earlier_beat) begin
        earlier_beats <= earlier_beats - 1'b1;
      end
      if (handshake) begin
        next_sequence <= beat.sequence_number + seq_t'(beat.count);
      end
      if (handshake && !earlier_beat) begin
        fresh <= 1'b0;
        ended <= beat.kind == BEAT_END_OF_SESSION;
      end
      if (started && !started_before) begin
        ended <= 1'b0;
      end
    end
  end

  // Hold the first copy taken of each number
  // A shadow of one entry follows watch_sequence alone, as in the proofs.
  copy_t shadow[SHADOW_DEPTH];
  logic [NUM_INPUTS-1:0] take;
  logic any_take;
  input_e take_input;
  stream_event_t take_head;
  logic [SLOT_W-1:0] take_slot;
  logic [SLOT_W-1:0] beat_slot;
  logic tracked_take;
  logic tracked_beat;
  copy_t take_copy;
  copy_t beat_copy;

  function automatic logic [SLOT_W-1:0] slot_of(seq_t number);
    return (SHADOW_DEPTH > 1) ? SLOT_W'(number) : '0;
  endfunction

  function automatic logic is_tracked(seq_t number);
    return (SHADOW_DEPTH > 1) || (number == watch_sequence);
  endfunction

  always_comb begin
    take = '0;
    take_input = INPUT_NONE;
    take_head = head[0];
    for (int index = NUM_INPUTS - 1; index >= 0; index--) begin
      take[index] = taken[index] && head_valid[index] && (head[index].kind == EVENT_MESSAGE);
      if (take[index]) begin
        take_input = input_e'(index);
        take_head  = head[index];
      end
    end
  end

  assign any_take = take != '0;
  assign take_slot = slot_of(take_head.sequence_number);
  assign beat_slot = slot_of(beat.sequence_number);
  assign tracked_take = any_take && is_tracked(take_head.sequence_number);
  assign tracked_beat = handshake && !earlier_beat && (beat.kind == BEAT_MESSAGE) && is_tracked(
      beat.sequence_number
  );
  assign take_copy = shadow[take_slot];
  assign beat_copy = shadow[beat_slot];

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SHADOW_DEPTH; slot++) begin
      if (!rst_n) begin
        shadow[slot].valid <= 1'b0;
      end else if (tracked_take && (take_slot == SLOT_W'(slot))) begin
        shadow[slot] <= '{
            valid: 1'b1,
            sequence_number: take_head.sequence_number,
            source: take_input,
            receive_time: take_head.receive_time,
            length: take_head.length,
            data: take_head.data
        };
      end else if ((started && !started_before)
          || (tracked_beat && (beat_slot == SLOT_W'(slot)))) begin
        shadow[slot].valid <= 1'b0;
      end
    end
  end

  // Compare the message bytes within the length only
  message_data_t byte_mask;

  always_comb begin
    byte_mask = '0;
    for (int index = 0; index < MAX_MESSAGE; index++) begin
      if (index < int'(beat_copy.length)) byte_mask[8*index+:8] = 8'hFF;
    end
  end

  // Find a taken number inside a gap beat
  logic gap_beat;
  logic gap_holds_copy;

  assign gap_beat = handshake && !earlier_beat && (beat.kind == BEAT_GAP);

  always_comb begin
    gap_holds_copy = 1'b0;
    if (gap_beat) begin
      for (int slot = 0; slot < SHADOW_DEPTH; slot++) begin
        if (shadow[slot].valid && ((shadow[slot].sequence_number - beat.sequence_number)
            < seq_t'(beat.count))) begin
          gap_holds_copy = 1'b1;
        end
      end
    end
  end

  // Time each stall against the stall bound of Gap recovery
  // STATUS.STALL shows a stall two cycles after it begins, so each stall is
  // dated and matched to its E two cycles back. A stall is left unchecked
  // where the bound is not given: egress TREADY low, a timer setting or the
  // step of time_ns changed, AB_WAIT not above the step, or REQUEST_TIMEOUT
  // zero with requests on. A change is looked for from the cycle the stall is
  // dated from, so the two cycles before STATUS.STALL shows it count too.
  stamp_t time_back[2];
  seq_t expected_back[2];
  stamp_t step;
  stamp_t step_before;
  stamp_t stall_start;
  logic stall_open;
  logic stall_waived;
  seq_t stall_expected;
  stamp_t stall_limit;
  logic [OVER_W-1:0] late_cycles;
  logic [OVER_W-1:0] late_first;
  logic [OVER_W-1:0] late_now;
  logic [OVER_W-1:0] allowed_cycles;
  logic [OVER_W-1:0] holds;
  logic requests_on;
  logic new_stall;
  logic settings_changed;
  logic [1:0] changed_back;
  logic settings_outside;
  timer_t ab_wait_before;
  timer_t request_timeout_before;
  logic [RETRY_W-1:0] retry_limit_before;
  logic recovery_enable_before;

  assign requests_on = recovery_enable && (retry_limit != '0);
  assign stall_limit = stamp_t'(ab_wait) + (requests_on ?
      (stamp_t'(retry_limit) + 1'b1) * stamp_t'(request_timeout) : '0);
  assign allowed_cycles = OVER_W'(DECISION_CYCLES) * (requests_on ? OVER_W'(retry_limit) + OVER_W'(2)
      : OVER_W'(1)) + OVER_W'(LATE_START_CYCLES) + OVER_W'(DRAIN_CYCLES) + holds;
  assign step = time_ns - time_back[0];
  assign new_stall = stall && (!stall_open || (expected_back[1] != stall_expected));
  assign settings_changed = (ab_wait != ab_wait_before) || (request_timeout != request_timeout_before)
      || (retry_limit != retry_limit_before) || (recovery_enable != recovery_enable_before)
      || (step != step_before);
  assign settings_outside = (stamp_t'(ab_wait) <= step) || (requests_on && (request_timeout == '0));

  // Add a cycle for each commit cycle in which a message holds the loss
  // The window carries a loss out in the fourth cycle after it first sees it,
  // one cycle later for each commit cycle in which a message head reaches its
  // stream.
  logic [NUM_INPUTS-1:0] head_valid_before;
  logic head_arrived;
  logic loss_pending;
  logic [1:0] commit_left;
  logic commit_now;

  always_comb begin
    head_arrived = 1'b0;
    for (int index = 0; index < NUM_INPUTS; index++) begin
      if (head_valid[index] && !head_valid_before[index] && (head[index].kind == EVENT_MESSAGE)) begin
        head_arrived = 1'b1;
      end
    end
  end

  assign commit_now = loss_pending && (commit_left == '0);

  always_ff @(posedge clk) begin
    head_valid_before <= head_valid;
    if (!rst_n || !enable || !stall || new_stall) begin
      loss_pending <= 1'b0;
      commit_left  <= '0;
      holds        <= '0;
    end else if (!loss_pending) begin
      loss_pending <= loss_valid;
      commit_left  <= 2'd2;
    end else if (commit_now) begin
      loss_pending <= head_arrived;
      if (head_arrived) holds <= holds + 1'b1;
    end else begin
      commit_left <= commit_left - 1'b1;
    end
  end

  // Count the cycles from the first one at the timer sum, this one included
  assign late_first = OVER_W'(stall_limit == '0) + OVER_W'((time_back[0] - time_back[1]) >= stall_limit)
      + OVER_W'((time_ns - time_back[1]) >= stall_limit);
  assign late_now = late_cycles + OVER_W'((time_ns - stall_start) >= stall_limit);

  always_ff @(posedge clk) begin
    ab_wait_before <= ab_wait;
    request_timeout_before <= request_timeout;
    retry_limit_before <= retry_limit;
    recovery_enable_before <= recovery_enable;
    time_back[0] <= time_ns;
    time_back[1] <= time_back[0];
    expected_back[0] <= expected;
    expected_back[1] <= expected_back[0];
    step_before <= step;
    changed_back <= {changed_back[0], settings_changed};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable || !stall) begin
      stall_open   <= 1'b0;
      stall_waived <= 1'b0;
      late_cycles  <= '0;
    end else if (new_stall) begin
      stall_open <= 1'b1;
      stall_expected <= expected_back[1];
      stall_start <= time_back[1];
      stall_waived <= !egress_tready || settings_outside || settings_changed || (changed_back != '0);
      late_cycles <= late_first;
    end else begin
      if (!egress_tready || settings_changed || settings_outside) stall_waived <= 1'b1;
      if (late_now <= allowed_cycles) late_cycles <= late_now;
    end
  end

  // Beats leave contiguous, each number once, from the start of the feed
  a_first_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(handshake && !earlier_beat && fresh) || (beat.sequence_number == start_number));

  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(handshake && !fresh) || (beat.sequence_number == next_sequence));

  a_beat_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      !handshake || (beat.kind inside {BEAT_MESSAGE, BEAT_GAP, BEAT_END_OF_SESSION}));

  a_message_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(handshake && (beat.kind == BEAT_MESSAGE)) || ((beat.count == gap_count_t'(1))
      && (beat.source != INPUT_NONE)));

  a_gap_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(handshake && (beat.kind == BEAT_GAP)) || ((beat.count != '0) && (beat.source == INPUT_NONE)
      && (egress_tkeep == '0) && (egress_tdata == '0)));

  a_end_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(handshake && (beat.kind == BEAT_END_OF_SESSION)) || ((beat.count == '0)
      && (beat.source == INPUT_NONE) && (egress_tkeep == '0) && (egress_tdata == '0)));

  a_nothing_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) !(handshake && !earlier_beat && ended));

  // Each message leaves with its first copy taken
  a_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracked_take || !take_copy.valid || (take_copy.sequence_number != take_head.sequence_number));

  a_taken_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracked_take || !take_copy.valid || (take_copy.sequence_number == take_head.sequence_number));

  a_taken_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(any_take && !fresh) || (take_head.sequence_number >= next_sequence));

  a_single_take :
  assert property (@(posedge clk) disable iff (!rst_n) (take & (take - 1'b1)) == '0);

  a_first_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracked_beat || (beat_copy.valid && (beat_copy.sequence_number == beat.sequence_number)
      && (beat.source == beat_copy.source) && (beat.time_ns == beat_copy.receive_time)
      && (egress_tkeep == EGRESS_KEEP_W'((65'(1) << beat_copy.length) - 1'b1))
      && (((egress_tdata ^ beat_copy.data) & byte_mask) == '0)));

  a_gap_skips_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !gap_holds_copy);

  // Taken numbers held in the window
  // Every number in the write stage, the RAM or the beat stage was taken and
  // keeps the first copy. Where the checker watches the window's pushes
  // (AT_PUSH), a taken number that has not been pushed is also in one of
  // them, since nothing else holds it. The proofs (SCAN_ALL) check every
  // window and shadow slot in each cycle. Simulation checks one slot of each
  // per cycle, in turn, because the full scans slow the long tests about
  // fivefold.
  localparam int WINDOW_W = $clog2(WINDOW);
  localparam int SCAN_W = (SLOT_W > WINDOW_W) ? SLOT_W : WINDOW_W;

  logic [SCAN_W-1:0] scan_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_q <= '0;
    end else begin
      scan_q <= scan_q + 1'b1;
    end
  end

  logic  write_tracked;
  logic  beat_tracked;
  logic  window_untaken;
  logic  shadow_lost;
  logic  shadow_stray;
  copy_t write_copy;
  copy_t stage_copy;

  function automatic logic same_entry(copy_t copy, entry_t entry);
    return copy.valid && (copy.source == entry.source) && (copy.receive_time == entry.receive_time)
        && (copy.length == entry.length) && (copy.data == entry.data);
  endfunction

  assign write_tracked = write_valid && is_tracked(write_sequence);
  assign beat_tracked = beat_valid && (beat_kind == BEAT_MESSAGE) && is_tracked(beat_sequence);
  assign write_copy = shadow[slot_of(write_sequence)];
  assign stage_copy = shadow[slot_of(beat_sequence)];

  function automatic logic window_slot_untaken(int slot);
    seq_t  number;
    copy_t copy;
    number = expected + seq_t'(WINDOW_W'(WINDOW_W'(slot) - expected[WINDOW_W-1:0]));
    copy   = shadow[slot_of(number)];
    return started && present[slot] && is_tracked(
        number
    ) && !(copy.valid && (copy.sequence_number == number));
  endfunction

  function automatic logic shadow_slot_stray(int slot);
    return shadow[slot].valid && ((slot_of(shadow[slot].sequence_number) != SLOT_W'(slot)) ||
                                  !is_tracked(shadow[slot].sequence_number));
  endfunction

  function automatic logic shadow_slot_lost(int slot);
    seq_t number;
    number = shadow[slot].sequence_number;
    return AT_PUSH && started && started_before && shadow[slot].valid
        && !(write_valid && (write_sequence == number))
        && !(present[number[WINDOW_W-1:0]] && (number >= expected)
        && (number - expected < seq_t'(WINDOW)))
        && !(beat_valid && (beat_kind == BEAT_MESSAGE) && (beat_sequence == number));
  endfunction

  if (SCAN_ALL) begin : g_scan_all
    always_comb begin
      window_untaken = 1'b0;
      shadow_lost = 1'b0;
      shadow_stray = 1'b0;
      for (int slot = 0; slot < WINDOW; slot++) begin
        if (window_slot_untaken(slot)) window_untaken = 1'b1;
      end
      for (int slot = 0; slot < SHADOW_DEPTH; slot++) begin
        if (shadow_slot_stray(slot)) shadow_stray = 1'b1;
        if (shadow_slot_lost(slot)) shadow_lost = 1'b1;
      end
    end
  end else begin : g_scan_one
    always_comb begin
      window_untaken = window_slot_untaken(int'(scan_q) % WINDOW);
      shadow_stray = shadow_slot_stray(int'(scan_q) % SHADOW_DEPTH);
      shadow_lost = shadow_slot_lost(int'(scan_q) % SHADOW_DEPTH);
    end
  end

  a_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !write_tracked || (same_entry(
      write_copy, write_entry
  ) && (write_copy.sequence_number == write_sequence)));

  a_beat_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_tracked || (same_entry(
      stage_copy, beat_entry
  ) && (stage_copy.sequence_number == beat_sequence)));

  a_window_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !window_untaken);

  a_taken_held :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_lost);

  a_shadow_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_stray);

  // A jump never passes a message waiting at a stream head
  // Messages at or above the end number, or beside an end of session of line
  // A or B with a number not above theirs, are dropped and may be passed.
  logic head_passed;
  logic [NUM_INPUTS-1:0] head_past_end;

  always_comb begin
    head_passed = 1'b0;
    for (int index = 0; index < NUM_INPUTS; index++) begin
      head_past_end[index] = end_known && (head[index].sequence_number >= end_sequence);
      for (int line = int'(INPUT_A); line <= int'(INPUT_B); line++) begin
        if (head_valid[line] && (head[line].kind == EVENT_END_OF_SESSION)
            && (head[line].sequence_number <= head[index].sequence_number)) begin
          head_past_end[index] = 1'b1;
        end
      end
      if (jump && head_valid[index] && (head[index].kind == EVENT_MESSAGE) && !head_past_end[index]
          && (head[index].sequence_number >= expected) && (head[index].sequence_number < jump_target)) begin
        head_passed = 1'b1;
      end
    end
  end

  a_jump_keeps_heads :
  assert property (@(posedge clk) disable iff (!rst_n) !head_passed);

  // Heads are well formed
  logic head_malformed;

  always_comb begin
    head_malformed = 1'b0;
    for (int index = 0; index < NUM_INPUTS; index++) begin
      if (head_valid[index] && !(head[index].kind inside {EVENT_MESSAGE, EVENT_HEARTBEAT,
          EVENT_END_OF_SESSION})) begin
        head_malformed = 1'b1;
      end
      if (head_valid[index] && (head[index].kind == EVENT_MESSAGE)
          && ((head[index].length < length_t'(MIN_MESSAGE))
          || (head[index].length > length_t'(MAX_MESSAGE)))) begin
        head_malformed = 1'b1;
      end
    end
  end

  a_head_form :
  assert property (@(posedge clk) disable iff (!rst_n) !head_malformed);

  // A stall ends within its timers, its decisions and the drain
  a_stall_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stall && stall_open && !new_stall && !stall_waived && (expected == stall_expected))
      || (late_now <= allowed_cycles))
  else
    $error(
        "stall at E %0d still open %0d cycles past its timer sum of %0d ns, %0d allowed",
        stall_expected,
        late_now,
        stall_limit,
        allowed_cycles
    );

endmodule

// Proofs instantiate the checker in their own harness
`ifndef FORMAL
bind gz_feed_top gz_feed_order_chk #(
    .WINDOW(WINDOW)
) u_feed_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .time_ns(time_ns),
    .enable(config_bus.settings.enable),
    .recovery_enable(config_bus.settings.recovery_enable),
    .start_sequence(config_bus.settings.start_sequence),
    .ab_wait(config_bus.settings.ab_wait),
    .request_timeout(config_bus.settings.request_timeout),
    .retry_limit(config_bus.settings.retry_limit),
    .head_valid({stream_bus[2].valid, stream_bus[1].valid, stream_bus[0].valid}),
    .head({stream_bus[2].head, stream_bus[1].head, stream_bus[0].head}),
    .taken(status_bus.taken),
    .started(status_bus.started),
    .expected(status_bus.expected),
    .stall(status_bus.stall),
    .loss_valid(loss_bus.loss_valid),
    .push(egress_bus.push),
    .egress_tvalid(m_egress_tvalid),
    .egress_tready(m_egress_tready),
    .egress_tdata(m_egress_tdata),
    .egress_tkeep(m_egress_tkeep),
    .egress_tuser(m_egress_tuser),
    .watch_sequence('0),
    .write_valid(u_window.write_valid_q),
    .write_sequence(u_window.write_sequence_q),
    .write_entry(u_window.write_entry_q),
    .present(u_window.present_q),
    .beat_valid(u_window.beat_valid_q),
    .beat_kind(u_window.beat_kind_q),
    .beat_sequence(u_window.beat_sequence_q),
    .beat_entry(u_window.beat_entry),
    .jump(u_window.jump_bus.jump_sent),
    .jump_target(u_window.jump_bus.target),
    .end_known(window_bus.end_valid),
    .end_sequence(window_bus.end_sequence)
);
`endif
