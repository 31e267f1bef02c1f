// Ordering core proof harness

module gz_feed_order_formal #(
    parameter int WINDOW = 4,
    parameter int DATA_BITS = 2,
    parameter int SPAN = WINDOW + 3,
    parameter logic [63:0] NUMBER_BASE = 64'h0000_0000_FFFF_FFF8,
    parameter logic [63:0] GAP_LIMIT = 64'd2,
    localparam int OFFSET_W = $clog2(SPAN + 2),
    localparam int NEAR_W = 3,
    localparam int WATCH_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic start_set,
    input logic [NEAR_W-1:0] start_offset,
    input logic [WATCH_W-1:0] watch_offset,
    input logic [NEAR_W-1:0] first_offset,
    input logic [gz_feed_pkg::NUM_INPUTS-1:0] offer,
    input gz_feed_pkg::event_kind_e [gz_feed_pkg::NUM_INPUTS-1:0] offer_kind,
    input logic [gz_feed_pkg::NUM_INPUTS-1:0][OFFSET_W-1:0] offer_offset,
    input gz_feed_pkg::length_t [gz_feed_pkg::NUM_INPUTS-1:0] offer_length,
    input logic [gz_feed_pkg::NUM_INPUTS-1:0][DATA_BITS-1:0] offer_data,
    input logic [gz_feed_pkg::NUM_INPUTS-1:0][DATA_BITS-1:0] offer_time,
    input logic loss_offer,
    input logic loss_offer_forced,
    input logic loss_offer_bounded,
    input logic [OFFSET_W-1:0] loss_offer_offset,
    input logic egress_tready
);

  import gz_feed_pkg::*;

  // Numbers near the base
  // Every number is a fixed base or E plus a small offset.
  // The base sits just below 2^32, so that sums carry from the lower half of
  // the 64-bit numbers into the upper one.
  seq_t start_sequence;
  seq_t first_base;
  seq_t watch_sequence;

  assign start_sequence = start_set ? NUMBER_BASE + seq_t'(start_offset) : '0;
  assign first_base = NUMBER_BASE + seq_t'(first_offset);
  assign watch_sequence = NUMBER_BASE + seq_t'(watch_offset);

  gz_feed_config_if config_bus ();
  gz_feed_status_if #(.WINDOW(WINDOW)) status_bus ();
  gz_feed_stream_if stream_bus[NUM_INPUTS] ();
  gz_feed_window_if #(.WINDOW(WINDOW)) window_bus ();
  gz_feed_loss_if loss_bus ();
  gz_feed_egress_if egress_bus ();

  logic egress_tvalid;
  message_data_t egress_tdata;
  logic [EGRESS_KEEP_W-1:0] egress_tkeep;
  logic egress_tlast;
  egress_user_t egress_tuser;

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (rst_n);
  end

  // Count time one nanosecond a cycle
  stamp_t time_ns;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_ns <= '0;
    end else begin
      time_ns <= time_ns + 1'b1;
    end
  end

  // Hold the settings while the feed is enabled
  // The feed can be disabled and enabled again at any time after reset.
  // START_SEQ changes only while the feed is disabled, as the control port
  // refuses the write otherwise.
  logic enable_before;
  logic settings_held;
  config_t settings_before;

  seq_t watch_before;
  seq_t first_base_before;

  always_ff @(posedge clk) begin
    watch_before <= watch_sequence;
    first_base_before <= first_base;
    enable_before <= enable && rst_n;
    settings_held <= rst_n;
    settings_before <= config_bus.settings;
  end

  always_comb begin
    config_bus.settings = '0;
    config_bus.settings.enable = enable;
    config_bus.settings.start_sequence = start_sequence;
  end

  always_comb begin
    if (!rst_n) assume (!enable);
    if (settings_held && enable_before) begin
      assume (config_bus.settings.start_sequence == settings_before.start_sequence);
    end
    if (settings_held) begin
      assume (watch_sequence == watch_before);
      assume (first_base == first_base_before);
    end
  end

  // Offer stream heads as a splitter does
  // A head stays until it is taken, holds a message of 6 to 64 bytes with
  // zero bytes beyond its length, and carries a number from base - 2 to
  // base + SPAN - 1. The base is E once the feed has started, and before
  // that START_SEQ or, when it is zero, a free number. Message bytes and
  // receive times above DATA_BITS are zero, because the core never looks at
  // them.
  stream_event_t head[NUM_INPUTS];
  stream_event_t head_before[NUM_INPUTS];
  logic [NUM_INPUTS-1:0] head_valid;
  logic [NUM_INPUTS-1:0] waiting;
  logic [NUM_INPUTS-1:0] ready_all;
  seq_t base;

  always_comb begin
    if (window_bus.started) begin
      base = window_bus.expected;
    end else if (start_sequence != '0) begin
      base = start_sequence;
    end else begin
      base = first_base;
    end
  end

  for (genvar index = 0; index < NUM_INPUTS; index++) begin : g_stream
    stream_event_t offered;

    always_comb begin
      offered = '0;
      offered.kind = offer_kind[index];
      offered.sequence_number = base + seq_t'(offer_offset[index]) - seq_t'(2);
      offered.receive_time[DATA_BITS-1:0] = offer_time[index];
      if (offer_kind[index] == EVENT_MESSAGE) begin
        offered.length = offer_length[index];
        offered.data[DATA_BITS-1:0] = offer_data[index];
      end
    end

    assign head_valid[index] = enable && (waiting[index] || offer[index]);
    assign head[index] = waiting[index] ? head_before[index] : offered;
    assign stream_bus[index].valid = head_valid[index];

    // Show an empty stream as a splitter does
    always_comb begin
      stream_bus[index].head = head[index];
      if (!head_valid[index]) begin
        stream_bus[index].head.kind = EVENT_NONE;
      end
    end

    assign ready_all[index] = stream_bus[index].ready;

    always_ff @(posedge clk) begin
      waiting[index] <= rst_n && enable && head_valid[index] && !ready_all[index];
      head_before[index] <= head[index];
    end

    always_comb begin
      assume (offer_kind[index] inside {EVENT_MESSAGE, EVENT_HEARTBEAT, EVENT_END_OF_SESSION});
      assume (int'(offer_offset[index]) < SPAN + 2);
      if (offer_kind[index] == EVENT_MESSAGE) begin
        assume ((offer_length[index] >= length_t'(MIN_MESSAGE))
            && (offer_length[index] <= length_t'(MAX_MESSAGE)));
      end
    end
  end

  // Ordering core and egress
  gz_feed_arbiter #(
      .WINDOW(WINDOW)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .config_bus(config_bus.user),
      .line_a(stream_bus[INPUT_A].arbiter),
      .line_b(stream_bus[INPUT_B].arbiter),
      .recovery(stream_bus[INPUT_RECOVERY].arbiter),
      .window(window_bus.arbiter),
      .loss(loss_bus.arbiter),
      .status(status_bus.arbiter)
  );

  gz_feed_window #(
      .WINDOW(WINDOW),
      .GAP_LIMIT(GAP_LIMIT)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .config_bus(config_bus.user),
      .window(window_bus.window),
      .loss(loss_bus.window),
      .egress(egress_bus.window),
      .status(status_bus.window)
  );

  // Offer free losses in place of the recovery unit
  // A loss is held until the window takes it, as the recovery unit holds it,
  // and its limit is above E or all ones, as the recovery unit sets it.
  logic loss_waiting;
  logic forced_before;
  seq_t limit_before;

  always_ff @(posedge clk) begin
    loss_waiting  <= rst_n && loss_bus.loss_valid && !loss_bus.loss_ready;
    forced_before <= loss_bus.loss_forced;
    limit_before  <= loss_bus.loss_limit;
  end

  assign loss_bus.loss_valid = rst_n && (loss_waiting || loss_offer);
  assign loss_bus.loss_forced = loss_waiting ? forced_before : loss_offer_forced;
  assign loss_bus.loss_limit = loss_waiting ? limit_before
      : (loss_offer_bounded ? window_bus.expected + seq_t'(loss_offer_offset) + 1'b1 : '1);
  assign status_bus.stall = 1'b0;
  assign status_bus.request_outstanding = 1'b0;
  assign status_bus.gap_opened = 1'b0;
  assign status_bus.gap_filled = 1'b0;
  assign status_bus.request_sent = 1'b0;
  assign status_bus.repeat_sent = 1'b0;

  gz_feed_egress u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .egress(egress_bus.egress),
      .m_egress_tvalid(egress_tvalid),
      .m_egress_tready(egress_tready),
      .m_egress_tdata(egress_tdata),
      .m_egress_tkeep(egress_tkeep),
      .m_egress_tlast(egress_tlast),
      .m_egress_tuser(egress_tuser)
  );

  logic [EGRESS_DEPTH-1:0] egress_filled;

  assign egress_filled = u_egress.filled;

  // Pack the heads for the checker
  stream_event_t [NUM_INPUTS-1:0] head_packed;

  always_comb begin
    for (int index = 0; index < NUM_INPUTS; index++) begin
      head_packed[index] = head[index];
    end
  end

  // Check the beats as they enter the egress FIFO
  // The FIFO keeps their order (gz_feed_egress proof), so the checker reads
  // the window's pushes as a stream that is always ready.
  egress_user_t pushed_user;

  assign pushed_user = egress_bus.beat.user;

  gz_feed_order_chk #(
      .WINDOW(WINDOW),
      .SHADOW_DEPTH(1),
      .AT_PUSH(1'b1),
      .SCAN_ALL(1'b1)
  ) u_order_chk (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .enable(enable),
      .recovery_enable(1'b0),
      .start_sequence(start_sequence),
      .ab_wait('0),
      .request_timeout('0),
      .retry_limit('0),
      .head_valid(head_valid),
      .head(head_packed),
      .taken(status_bus.taken),
      .started(status_bus.started),
      .expected(status_bus.expected),
      .stall(status_bus.stall),
      .loss_valid(loss_bus.loss_valid),
      .push(egress_bus.push),
      .egress_tvalid(egress_bus.push),
      .egress_tready(1'b1),
      .egress_tdata(egress_bus.beat.data),
      .egress_tkeep(egress_bus.beat.keep),
      .egress_tuser(pushed_user),
      .watch_sequence(watch_sequence),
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

  // Follow the number each window slot stands for
  seq_t owner[WINDOW];

  always_ff @(posedge clk) begin
    if (u_window.landing_store) begin
      owner[u_window.write_address_q] <= u_window.write_sequence_q;
    end
  end

  // Name the state that the invariants relate
  localparam int SLOT_W = $clog2(WINDOW);
  localparam seq_t FORCED_BACK = seq_t'(((WINDOW / 2 > 1) ? WINDOW / 2 : 1) - 1);

  typedef logic [SLOT_W-1:0] slot_t;

  logic live;
  logic settled;
  logic refresh_any;
  seq_t expected;
  seq_t pending;
  seq_t next_number;
  seq_t beat_end;
  slot_t watch_slot;
  entry_t watch_entry;
  entry_t beat_stage_entry;
  logic [3:0] refresh_bits;
  logic watch_in_ram;
  logic [3:0] filled_count;

  assign live = u_window.started_q;
  assign settled = live && u_order_chk.started_before;
  assign expected = u_window.expected_q;
  assign refresh_bits = {1'b0, u_window.refresh_q, u_window.refresh_middle_q, u_window.refresh_late_q};
  assign refresh_any = refresh_bits != '0;
  assign next_number = u_order_chk.fresh ? u_order_chk.start_number : u_order_chk.next_sequence;
  assign beat_end = u_window.beat_sequence_q + seq_t'(u_window.beat_count_q);
  assign pending = u_window.beat_valid_q ? beat_end : next_number;
  assign watch_slot = watch_sequence[SLOT_W-1:0];
  assign watch_entry = '{
          source: u_order_chk.shadow[0].source,
          receive_time: u_order_chk.shadow[0].receive_time,
          length: u_order_chk.shadow[0].length,
          data: u_order_chk.shadow[0].data
      };
  assign beat_stage_entry = u_window.beat_from_ram_q ? u_window.ram_entry : u_window.beat_entry_q;
  assign watch_in_ram = u_window.present_q[watch_slot] && (owner[watch_slot] == watch_sequence);

  logic valid_stray;
  logic valid_over;
  logic head_malformed;

  always_comb begin
    valid_stray = 1'b0;
    valid_over = 1'b0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      if (u_window.present_q[slot]) begin
        if (owner[slot] < expected || owner[slot] >= expected + seq_t'(WINDOW)
            || owner[slot][SLOT_W-1:0] != slot_t'(slot)) begin
          valid_stray = 1'b1;
        end
        if (owner[slot] >= u_arbiter.highest_q
            || entry_t'(u_window.u_ram.g_flops.memory[slot]).source == INPUT_NONE) begin
          valid_over = 1'b1;
        end
      end
    end
  end

  always_comb begin
    head_malformed = 1'b0;
    for (int index = 0; index < NUM_INPUTS; index++) begin
      if (waiting[index] && !(head_before[index].kind inside {EVENT_MESSAGE, EVENT_HEARTBEAT,
          EVENT_END_OF_SESSION})) begin
        head_malformed = 1'b1;
      end
      if (waiting[index] && (head_before[index].kind == EVENT_MESSAGE)
          && ((head_before[index].length < length_t'(MIN_MESSAGE))
          || (head_before[index].length > length_t'(MAX_MESSAGE)))) begin
        head_malformed = 1'b1;
      end
    end
  end

  always_comb begin
    filled_count = '0;
    for (int index = 0; index < EGRESS_DEPTH; index++) begin
      filled_count = filled_count + 4'(egress_filled[index]);
    end
  end

  // Keep numbers below 2^62, which no session reaches, so that no sum wraps
  always_comb begin
    if (rst_n) assume (expected < 64'h4000_0000_0000_0000);
  end

  // Check the invariants that carry the order proof by induction
`ifndef NO_INVARIANTS
  always_comb begin
    if (rst_n) begin
      // E, E + 1 and the window ends
      if (live && !u_window.refresh_q) begin
        a_expected_copies: assert (u_window.expected_copy_q == expected);
        a_expected_copies_2: assert (u_window.expected_base_q == expected);
        a_expected_copies_3: assert (u_window.expected_slot_q == expected[SLOT_W-1:0]);
        a_expected_copies_4: assert (u_window.read_address_q == expected[SLOT_W-1:0]);
      end
      if (live && !u_window.refresh_q && !u_window.refresh_middle_q) begin
        a_expected_slots: assert (u_window.expected_slots_q == WINDOW'(1) << expected[SLOT_W-1:0]);
      end
      if (live && !refresh_any) begin
        a_expected_ends: assert (u_window.expected_plus_q == expected + 1'b1);
        a_expected_ends_2: assert (u_window.expected_limit_q == expected + seq_t'(WINDOW));
        a_expected_ends_3: assert (u_window.expected_plus_limit_q == expected + seq_t'(WINDOW + 1));
        a_expected_ends_4: assert (u_window.expected_forced_q == expected + FORCED_BACK);
      end
      a_refresh: assert ((refresh_bits & (refresh_bits - 1'b1)) == '0);
      if (refresh_any) a_refresh_2: assert (live && u_window.u_jump.search_left_q == '0);
      if (u_window.u_jump.jump_beat_q) a_refresh_3: assert (u_window.refresh_q);
      if (live) begin
        a_highest: assert (u_arbiter.highest_q >= expected);
        if (u_window.ended_q) a_ended: assert (u_arbiter.end_known_q && u_arbiter.end_sequence_q == expected);
      end

      // Feed stopped or ended
      if (!live) begin
        a_stopped: assert (!u_window.ended_q && !u_arbiter.end_known_q && !refresh_any);
        a_stopped_2: assert (!u_window.u_jump.jump_beat_q && u_window.u_jump.search_left_q == '0);
      end
      if (u_window.ended_q) begin
        a_ended_2: assert (!u_window.u_jump.tail_valid_q && !u_window.u_jump.jump_beat_q);
      end

      // Bitmap against the numbers in the RAM
      if (!live) a_stopped_3: assert (u_window.present_q == '0 && !u_window.write_valid_q);
      a_valid_in_window: assert (!valid_stray);
      a_valid_below_highest: assert (!valid_over);

      // Write stage
      if (u_window.write_valid_q) begin
        a_write_in_window: assert (u_window.write_sequence_q >= expected);
        a_write_in_window_2: assert (u_window.write_sequence_q < expected + seq_t'(WINDOW));
        a_write_stage: assert (u_window.write_sequence_q < u_arbiter.highest_q);
        a_write_in_window_3: assert (!u_window.present_q[u_window.write_address_q]);
        a_write_stage_2: assert (u_window.write_address_q == u_window.write_sequence_q[SLOT_W-1:0]);
        a_write_stage_3: assert (u_window.write_slots_q == WINDOW'(1) << u_window.write_address_q);
        a_write_stage_4: assert (u_window.write_at_expected_q == (u_window.write_sequence_q == expected));
        a_write_stage_5: assert (u_window.write_entry_q.source != INPUT_NONE);
      end else begin
        a_write_slots_idle: assert (u_window.write_slots_q == '0);
      end

      // Search and freeze
      if (u_window.u_jump.search_left_q != '0) begin
        a_search_frozen: assert (live && !u_window.u_jump.tail_valid_q);
      end
      if (u_window.u_jump.commit_due) a_search_frozen_2: assert (!u_window.write_valid_q);

      // Jump and long-gap tail
      a_jump_beat: assert (!(u_window.u_jump.jump_beat_q && u_window.u_jump.tail_valid_q));
      if (settled && u_window.u_jump.jump_beat_q) begin
        a_pending: assert (pending == u_window.u_jump.jump_base_q);
        a_jump_beat_2: assert (expected == u_window.u_jump.jump_base_q + u_window.u_jump.jump_span);
        a_jump_beat_3: assert (u_window.u_jump.jump_span != '0);
      end
      if (settled && u_window.u_jump.tail_valid_q) begin
        a_pending_2: assert (pending == u_window.u_jump.tail_start_q);
        a_tail: assert (expected == u_window.u_jump.tail_start_q + u_window.u_jump.tail_left_q);
        a_tail_2: assert (u_window.u_jump.tail_left_q != '0);
      end
      if (settled && !u_window.u_jump.jump_beat_q && !u_window.u_jump.tail_valid_q) begin
        a_pending_3: assert (pending == expected);
      end
      if (!live) a_stopped_4: assert (!u_window.u_jump.tail_valid_q);
      if (u_window.u_jump.tail_valid_q) begin
        a_tail_3: assert (!u_window.refresh_q && u_window.u_jump.tail_start_q < expected);
      end
      if (u_window.u_jump.jump_beat_q) a_jump_beat_4: assert (u_window.u_jump.jump_base_q <= expected);
      if (settled) a_pending_4: assert (next_number <= pending && pending <= expected);

      // Beat stage and egress
      if (u_window.beat_valid_q) begin
        case (u_window.beat_kind_q)
          BEAT_MESSAGE: begin
            a_beat_stage: assert (u_window.beat_count_q == gap_count_t'(1));
            a_beat_stage_2: assert (beat_stage_entry.source != INPUT_NONE);
          end
          BEAT_GAP: a_beat_stage_3: assert (u_window.beat_count_q != '0 && !u_window.beat_from_ram_q);
          BEAT_END_OF_SESSION: a_beat_stage_4: assert (u_window.beat_count_q == '0 && !u_window.beat_from_ram_q);
          default: a_beat_stage_5: assert (1'b0);
        endcase
      end
      if (u_window.beat_valid_q) a_beat_next: assert (u_window.beat_sequence_q == next_number);
      if (u_window.beat_valid_q && u_window.beat_kind_q == BEAT_END_OF_SESSION) begin
        a_beat_stage_6: assert (u_window.ended_q || !live);
      end
      if (settled) a_end_last: assert (u_window.ended_q == (u_order_chk.ended
          || (u_window.beat_valid_q && u_window.beat_kind_q == BEAT_END_OF_SESSION)));
      if (u_order_chk.ended) a_end_last_2: assert (!u_window.beat_valid_q && !u_window.u_jump.jump_beat_q);
      a_credits: assert (int'(u_window.credits_q) + int'(filled_count) + int'(u_window.beat_valid_q)
          + int'(egress_bus.credit) == EGRESS_DEPTH);
      a_credits_2: assert ((egress_filled & (egress_filled + 1'b1)) == '0);
      a_credits_3: assert (u_order_chk.in_flight == '0 && u_order_chk.earlier_beats == '0);

      // Heads held at their streams
      a_head_held: assert (!head_malformed);

      // First copy of the watched number in the RAM
      if (watch_in_ram) a_ram_first_copy: assert (u_window.u_ram.g_flops.memory[watch_slot] == watch_entry);
    end
  end
`endif

  // Reach delivery, gaps, forced losses, the end of session and a restart
  logic pushed;
  logic any_pushed;
  logic last_gap;
  logic tail_beat;
  logic [3:0] jump_history;

  assign pushed = egress_bus.push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_pushed <= 1'b0;
      last_gap <= 1'b0;
      tail_beat <= 1'b0;
      jump_history <= '0;
    end else begin
      if (pushed) begin
        any_pushed <= 1'b1;
        last_gap <= pushed_user.kind == BEAT_GAP;
      end
      tail_beat <= u_window.jump_bus.tail_sent;
      jump_history <= {jump_history[2:0], u_window.jump_bus.jump_sent};
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (pushed && (pushed_user.kind == BEAT_MESSAGE)
          && (pushed_user.sequence_number == watch_sequence));
      cover (pushed && (pushed_user.kind == BEAT_MESSAGE) && (pushed_user.source == INPUT_B));
      cover (pushed && (pushed_user.kind == BEAT_MESSAGE) && (pushed_user.source == INPUT_RECOVERY));
      cover (pushed && (pushed_user.kind == BEAT_GAP) && !status_bus.gap_forced);
      cover (pushed && (pushed_user.kind == BEAT_GAP) && (pushed_user.count > 16'd1));
      cover (status_bus.gap_forced);
      cover (pushed && (pushed_user.kind == BEAT_GAP) && tail_beat);
      cover (u_window.bypass && jump_history[3]);
      cover (pushed && (pushed_user.kind == BEAT_END_OF_SESSION) && last_gap);
      cover (pushed && (pushed_user.kind == BEAT_END_OF_SESSION));
      cover (!enable && enable_before && u_window.started_q && any_pushed);
      cover (pushed && (pushed_user.kind == BEAT_MESSAGE) && egress_filled[3] && !egress_tready);
    end
  end

endmodule
