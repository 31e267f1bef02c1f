// Feed ordering core unit testbench

module tb_gz_feed_core;
  import gz_feed_pkg::*;

  localparam int CYCLE_LIMIT = 3_000_000;
  localparam int QUIET_LIMIT = 20_000;
  localparam int GAP_LIMIT = 65_535;
  localparam int LATENCY_LIMIT = 2;
  localparam seq_t NO_LIMIT = '1;
  localparam int STREAMS = NUM_INPUTS;
  localparam int FORCED_ROOM = (WINDOW / 2 > 1) ? WINDOW / 2 : 1;

  // A loss commits three cycles after its decision, one cycle later for each
  // input whose message head arrives in a commit cycle, and its gap beat is
  // pushed two cycles after the commit. A commit that was cancelled and
  // decided again would cost four cycles more.
  localparam int COMMIT_PERIOD = 4;
  localparam int LOSS_TO_GAP_LIMIT = 5 + STREAMS;
  localparam int ARRIVALS = 24;

  // Event waiting for its stream head
  typedef struct {
    stream_event_t event_data;
    longint at;
  } item_t;

  // Message as the scoreboard saw it taken
  typedef struct {
    input_e source;
    message_data_t data;
    length_t length;
    stamp_t receive_time;
    longint cycle;
  } take_t;

  // Message head dropped as a duplicate
  typedef struct {
    seq_t   number;
    longint cycle;
  } drop_t;

  // Gap seen on the egress
  typedef struct {
    seq_t   first;
    seq_t   last;
    longint cycle;
  } gap_t;

  // Beat a directed case expects
  typedef struct {
    beat_kind_e kind;
    seq_t sequence_number;
    int count;
  } expect_t;

  logic   clk;
  logic   rst_n;
  stamp_t time_ns;

  gz_feed_config_if config_bus ();
  gz_feed_stream_if streams[STREAMS] ();
  gz_feed_window_if #(.WINDOW(WINDOW)) window_bus ();
  gz_feed_loss_if loss_bus ();
  gz_feed_egress_if egress_bus ();
  gz_feed_status_if #(.WINDOW(WINDOW)) status_bus ();

  gz_feed_arbiter #(
      .WINDOW(WINDOW)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .config_bus(config_bus.user),
      .line_a(streams[INPUT_A].arbiter),
      .line_b(streams[INPUT_B].arbiter),
      .recovery(streams[INPUT_RECOVERY].arbiter),
      .window(window_bus.arbiter),
      .loss(loss_bus.arbiter),
      .status(status_bus.arbiter)
  );

  gz_feed_window #(
      .WINDOW(WINDOW)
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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stream heads
  logic [STREAMS-1:0] head_valid;
  stream_event_t head[STREAMS];
  logic [STREAMS-1:0] head_ready;

  logic [STREAMS-1:0] position_mismatch;

  for (genvar index = 0; index < STREAMS; index++) begin : g_stream
    assign streams[index].valid = head_valid[index];
    assign streams[index].head = head[index];
    assign head_ready[index] = streams[index].ready;
    assign position_mismatch[index] = streams[index].started !== started_before
        || (started_before && streams[index].expected !== expected_before);
  end

  // Loss driver and egress sink
  logic loss_valid;
  logic loss_forced;
  seq_t loss_limit;
  logic credit;

  assign loss_bus.loss_valid = loss_valid;
  assign loss_bus.loss_forced = loss_forced;
  assign loss_bus.loss_limit = loss_limit;
  assign egress_bus.credit = credit;

  // Testbench state
  longint cycle;
  int tests_passed;
  int tests_failed;
  int errors;
  int seed;
  bit verbose;
  item_t pending[STREAMS][$];

  // Loss driver settings
  bit auto_loss;
  int stall_wait;
  int stall_cycles;
  int losses_done;
  int losses_forced;
  bit manual_request;
  bit manual_forced;
  seq_t manual_limit;
  longint loss_ready_cycle;
  longint loss_raised_cycle;

  // Egress sink settings
  int ready_percent;
  egress_beat_t sink[$];
  int pushes;
  longint last_push_cycle;
  int push_streak;
  int longest_streak;

  // Scoreboard
  bit session_open;
  seq_t out_next;
  bit end_sent;
  seq_t end_number;
  take_t taken[seq_t];
  drop_t drops[$];
  gap_t gaps[$];
  expect_t expected_beats[$];
  bit expect_strict;
  int delivered_count;
  int gap_beats;
  int duplicate_count;
  longint head_arrival[seq_t];
  longint presented[seq_t];
  int takes_by[STREAMS];
  int advances_by[NUM_INPUTS+1];
  int forced_beats;
  seq_t expected_before;
  logic started_before;
  int worst_latency;

  initial time_ns = 64'd1_000_000;

  always @(posedge clk) begin
    cycle   <= cycle + 1;
    time_ns <= time_ns + 64'd2;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL watchdog: %0d cycles", cycle);
      $fatal(1, "cycle watchdog expired");
    end
  end

  function automatic void fail(input string text);
    errors++;
    if (errors < 20) begin
      $error("cycle %0d: %s", cycle, text);
    end
  endfunction

  // Message contents that name the number and the input
  function automatic message_data_t content(input seq_t number, input input_e source);
    message_data_t data;
    for (int word = 0; word < MESSAGE_W / 64; word++) begin
      data[word*64+:64] = number * 64'h9E37_79B9_7F4A_7C15 + 64'(word) * 64'h1000_0001 + 64'(source);
    end
    return data;
  endfunction

  function automatic length_t length_of(input seq_t number);
    return length_t'(MIN_MESSAGE + int'(number % 64'(MAX_MESSAGE - MIN_MESSAGE + 1)));
  endfunction

  // Queue one event at a stream head, not before the given cycle
  function automatic void offer(input input_e source, input event_kind_e kind, input seq_t number,
                                input longint at);
    item_t item;
    item.event_data.kind = kind;
    item.event_data.sequence_number = number;
    item.event_data.length = (kind == EVENT_MESSAGE) ? length_of(number) : '0;
    item.event_data.data = (kind == EVENT_MESSAGE) ? content(number, source) : '0;
    item.event_data.receive_time = time_ns + 64'(at - cycle) * 2;
    item.at = at;
    pending[source].push_back(item);
  endfunction

  function automatic void send(input input_e source, input seq_t number, input longint at);
    offer(source, EVENT_MESSAGE, number, at);
  endfunction

  function automatic void expect_beat(input beat_kind_e kind, input seq_t number, input int count);
    expect_t beat;
    beat.kind = kind;
    beat.sequence_number = number;
    beat.count = count;
    expected_beats.push_back(beat);
  endfunction

  // Present the stream heads
  always @(posedge clk) begin
    for (int index = 0; index < STREAMS; index++) begin
      if (head_valid[index] && head_ready[index]) begin
        void'(pending[index].pop_front());
      end
    end
    for (int index = 0; index < STREAMS; index++) begin
      if (!rst_n) begin
        head_valid[index] <= 1'b0;
        head[index].kind <= EVENT_NONE;
      end else if (pending[index].size() > 0 && pending[index][0].at <= cycle + 1) begin
        head_valid[index] <= 1'b1;
        head[index] <= pending[index][0].event_data;
      end else begin
        head_valid[index] <= 1'b0;
        head[index].kind <= EVENT_NONE;
      end
    end
  end

  // Record takes and duplicate drops
  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < STREAMS; index++) begin
        if (head_valid[index] && head[index].kind == EVENT_MESSAGE && !presented.exists(
                head[index].sequence_number
            )) begin
          presented[head[index].sequence_number] = cycle;
        end
        if (head_valid[index] && head_ready[index] && head[index].kind == EVENT_MESSAGE) begin
          seq_t number;
          number = head[index].sequence_number;
          if (status_bus.taken[index]) begin
            take_t take;
            if (!session_open) begin
              fail($sformatf("message %0d taken outside a session", number));
            end
            if (taken.exists(number)) begin
              fail($sformatf("message %0d taken twice", number));
            end
            if (number < out_next) begin
              fail($sformatf("message %0d taken below the output position %0d", number, out_next));
            end
            takes_by[index]++;
            take.source = input_e'(index);
            take.data = head[index].data;
            take.length = head[index].length;
            take.receive_time = head[index].receive_time;
            take.cycle = cycle;
            taken[number] = take;
            if (!head_arrival.exists(number)) begin
              head_arrival[number] = cycle;
            end
          end else if (status_bus.duplicate[index]) begin
            drop_t drop;
            drop.number = number;
            drop.cycle  = cycle;
            drops.push_back(drop);
            duplicate_count++;
          end
        end
        if (status_bus.taken[index] && !(head_valid[index] && head_ready[index])) begin
          fail("take without a head handshake");
        end
        if (status_bus.duplicate[index] && status_bus.taken[index]) begin
          fail("head both taken and dropped");
        end
      end
    end
  end

  // Check every beat pushed to the egress
  always @(posedge clk) begin
    if (!rst_n && (egress_bus.push || loss_bus.loss_ready || head_ready != '0)) begin
      fail("transfer accepted during reset");
    end
    if (rst_n && egress_bus.push) begin
      egress_beat_t beat;
      beat = egress_bus.beat;
      pushes++;
      push_streak = (last_push_cycle == cycle - 1) ? push_streak + 1 : 1;
      if (push_streak > longest_streak) begin
        longest_streak = push_streak;
      end
      last_push_cycle = cycle;
      sink.push_back(beat);
      if (sink.size() > EGRESS_DEPTH) begin
        fail("egress FIFO overflow");
      end
      check_beat(beat);
    end
  end

  task automatic check_beat(input egress_beat_t beat);
    egress_user_t user;
    user = beat.user;
    if (verbose) begin
      $display("  beat kind %0d seq %0d count %0d source %0d", user.kind, user.sequence_number,
               user.count, user.source);
    end
    if (!session_open) begin
      fail("beat outside a session");
      return;
    end
    if (end_sent) begin
      fail("beat after the end of session");
    end
    if (expected_beats.size() > 0) begin
      expect_t want;
      want = expected_beats.pop_front();
      if (want.kind != user.kind || want.sequence_number != user.sequence_number
          || want.count != int'(user.count)) begin
        fail($sformatf(
             "beat kind %0d seq %0d count %0d, expected kind %0d seq %0d count %0d",
             user.kind,
             user.sequence_number,
             user.count,
             want.kind,
             want.sequence_number,
             want.count
             ));
      end
    end else if (expect_strict) begin
      fail($sformatf("unexpected beat kind %0d seq %0d", user.kind, user.sequence_number));
    end
    if (user.sequence_number != out_next) begin
      fail($sformatf("beat seq %0d breaks contiguity, expected %0d", user.sequence_number, out_next
           ));
    end
    case (user.kind)
      BEAT_MESSAGE: begin
        take_t take;
        logic [EGRESS_KEEP_W-1:0] keep;
        if (!taken.exists(user.sequence_number)) begin
          fail($sformatf("message %0d sent but never taken", user.sequence_number));
        end else begin
          take = taken[user.sequence_number];
          for (int index = 0; index < EGRESS_KEEP_W; index++) begin
            keep[index] = index < int'(take.length);
          end
          if (beat.data != take.data || beat.keep != keep || user.source != take.source
              || user.time_ns != take.receive_time || user.count != 16'd1) begin
            fail($sformatf("message %0d is not the first copy taken", user.sequence_number));
          end
          if (head_arrival.exists(user.sequence_number)) begin
            int latency;
            latency = int'(cycle - head_arrival[user.sequence_number]);
            if (latency > worst_latency) begin
              worst_latency = latency;
            end
          end
          taken.delete(user.sequence_number);
        end
        delivered_count++;
        out_next = user.sequence_number + 1;
      end
      BEAT_GAP: begin
        gap_t gap;
        if (user.count == '0 || beat.keep != '0 || beat.data != '0 || user.source != INPUT_NONE) begin
          fail($sformatf("malformed gap beat at %0d", user.sequence_number));
        end
        for (
            seq_t number = user.sequence_number;
            number < user.sequence_number + user.count;
            number++
        ) begin
          if (taken.exists(number)) begin
            fail($sformatf("gap over message %0d, taken in cycle %0d", number, taken[number].cycle
                 ));
          end
        end
        gap.first = user.sequence_number;
        gap.last  = user.sequence_number + user.count - 1;
        gap.cycle = cycle;
        gaps.push_back(gap);
        gap_beats++;
        out_next = user.sequence_number + user.count;
      end
      BEAT_END_OF_SESSION: begin
        if (user.count != '0 || user.source != INPUT_NONE) begin
          fail("malformed end-of-session beat");
        end
        if (user.sequence_number != end_number) begin
          fail($sformatf("end of session %0d, expected %0d", user.sequence_number, end_number));
        end
        end_sent = 1'b1;
      end
      default: fail("beat of unknown kind");
    endcase
  endtask

  // Pop the egress FIFO and return credits
  always @(posedge clk) begin
    if (!rst_n) begin
      credit <= 1'b0;
      sink.delete();
    end else if (sink.size() > 0 && $urandom_range(99) < ready_percent) begin
      void'(sink.pop_front());
      credit <= 1'b1;
    end else begin
      credit <= 1'b0;
    end
  end

  // Drive losses like the recovery unit
  // A held message forces a loss bounded by its own limit. A stall that lasts
  // stall_wait cycles is declared lost with no limit of its own.
  always @(posedge clk) begin
    if (!rst_n) begin
      loss_valid   <= 1'b0;
      loss_forced  <= 1'b0;
      loss_limit   <= NO_LIMIT;
      stall_cycles <= 0;
    end else begin
      stall_cycles <= loss_bus.stall ? stall_cycles + 1 : 0;
      if (loss_valid && loss_bus.loss_ready) begin
        loss_valid <= 1'b0;
        loss_ready_cycle = cycle;
        losses_done++;
        if (loss_forced) begin
          losses_forced++;
        end
      end else if (!loss_valid) begin
        if (manual_request) begin
          manual_request = 1'b0;
          loss_raised_cycle = cycle + 1;
          loss_valid  <= 1'b1;
          loss_forced <= manual_forced;
          loss_limit  <= manual_limit;
        end else if (auto_loss && loss_bus.held_valid) begin
          loss_valid  <= 1'b1;
          loss_forced <= 1'b1;
          loss_limit  <= loss_bus.held_sequence - seq_t'(FORCED_ROOM - 1);
        end else if (auto_loss && loss_bus.stall && stall_cycles >= stall_wait) begin
          loss_valid  <= 1'b1;
          loss_forced <= 1'b0;
          loss_limit  <= NO_LIMIT;
        end
      end
    end
  end

  // Check that the interface invariants hold every cycle
  always @(posedge clk) begin
    expected_before <= window_bus.expected;
    started_before  <= window_bus.started;
    if (rst_n && loss_bus.advance) begin
      advances_by[loss_bus.advance_source]++;
    end
    if (rst_n && status_bus.gap_forced) begin
      forced_beats++;
    end
    if (rst_n && status_bus.gap_beat != (egress_bus.push && egress_bus.beat.user.kind == BEAT_GAP)) begin
      fail("gap status differs from the gap beats pushed");
    end
    if (rst_n && status_bus.delivered != (egress_bus.push && egress_bus.beat.user.kind == BEAT_MESSAGE)) begin
      fail("delivered status differs from the message beats pushed");
    end
    if (rst_n && position_mismatch != '0) begin
      fail("stream position differs from the feed position of the cycle before");
    end
    if (rst_n && window_bus.started) begin
      if (window_bus.highest < window_bus.expected) begin
        fail("H below E");
      end
      if (loss_bus.expected != window_bus.expected || status_bus.expected != window_bus.expected) begin
        fail("E differs between the ports");
      end
    end
  end

  task automatic reset_dut();
    rst_n = 1'b0;
    config_bus.settings = '0;
    config_bus.settings.recovery_enable = 1'b1;
    for (int index = 0; index < STREAMS; index++) begin
      pending[index].delete();
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  // Open a session at a known first number
  task automatic open_session(input seq_t start_sequence, input seq_t first_number,
                              input seq_t end_at);
    config_bus.settings.enable = 1'b0;
    repeat (2) @(posedge clk);
    for (int index = 0; index < STREAMS; index++) begin
      pending[index].delete();
    end
    repeat (2) @(posedge clk);
    taken.delete();
    drops.delete();
    gaps.delete();
    expected_beats.delete();
    head_arrival.delete();
    presented.delete();
    expect_strict = 1'b0;
    out_next = first_number;
    end_sent = 1'b0;
    end_number = end_at;
    session_open = 1'b1;
    config_bus.settings.start_sequence = start_sequence;
    config_bus.settings.enable = 1'b1;
    @(posedge clk);
  endtask

  // Wait until the streams, the window and the egress are quiet
  task automatic settle(input int limit);
    int quiet;
    quiet = 0;
    for (int step = 0; step < limit && quiet < 40; step++) begin
      @(posedge clk);
      if (pending[INPUT_A].size() == 0 && pending[INPUT_B].size() == 0
          && pending[INPUT_RECOVERY].size() == 0 && !egress_bus.push && !loss_valid
          && sink.size() == 0 && !(auto_loss && loss_bus.stall)) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (quiet < 40) begin
      fail("core did not settle");
    end
  endtask

  // Check the drops and what is left over at the end of a case
  task automatic close_session(input string name, input bit want_end, input seq_t want_next);
    foreach (drops[index]) begin
      bit legal;
      drop_t drop;
      drop  = drops[index];
      legal = drop.number >= end_number;
      if (taken.exists(drop.number) && taken[drop.number].cycle <= drop.cycle) begin
        legal = 1'b1;
      end
      foreach (gaps[gap_index]) begin
        if (drop.number >= gaps[gap_index].first && drop.number <= gaps[gap_index].last
            && gaps[gap_index].cycle - 1 <= drop.cycle) begin
          legal = 1'b1;
        end
      end
      if (!legal && drop.number >= out_next) begin
        fail($sformatf("message %0d dropped as a duplicate but never sent", drop.number));
      end
    end
    if (taken.size() != 0 || (want_end && !end_sent)) begin
      $display(
          "  core state: E %0d H %0d started %0d ended %0d occupancy %0d stall %0d held %0d/%0d end %0d/%0d",
          window_bus.expected, window_bus.highest, window_bus.started, window_bus.ended,
          status_bus.occupancy, loss_bus.stall, loss_bus.held_valid, loss_bus.held_sequence,
          window_bus.end_valid, window_bus.end_sequence);
    end
    if (taken.size() != 0) begin
      fail($sformatf("%0d taken messages never sent, first %0d", taken.size(), first_key()));
    end
    if (expected_beats.size() != 0) begin
      fail($sformatf("%0d expected beats never sent", expected_beats.size()));
    end
    if (want_end && !end_sent) begin
      fail("end of session not sent");
    end
    if (!want_end && out_next != want_next) begin
      fail($sformatf("output stopped at %0d, expected %0d", out_next, want_next));
    end
    session_open = 1'b0;
    finish_case(name);
  endtask

  function automatic seq_t first_key();
    seq_t key;
    void'(taken.first(key));
    return key;
  endfunction

  task automatic finish_case(input string name);
    if (errors == 0) begin
      tests_passed++;
      $display("PASS case %s (%0d messages, %0d gap beats, %0d duplicates)", name, delivered_count,
               gap_beats, duplicate_count);
    end else begin
      tests_failed++;
      $display("FAIL case %s: %0d errors", name, errors);
    end
    errors = 0;
    delivered_count = 0;
    gap_beats = 0;
    duplicate_count = 0;
  endtask

  task automatic start_case(input string name);
    $display("case %s", name);
    auto_loss = 1'b1;
    stall_wait = 20;
    ready_percent = 100;
    manual_request = 1'b0;
    worst_latency = 0;
    longest_streak = 0;
    takes_by = '{default: 0};
    advances_by = '{default: 0};
    forced_beats = 0;
    push_streak = 0;
  endtask

  task automatic request_loss(input bit forced, input seq_t limit);
    manual_forced  = forced;
    manual_limit   = limit;
    manual_request = 1'b1;
  endtask

  task automatic wait_for_loss();
    int losses_before;
    losses_before = losses_done;
    while (losses_done == losses_before) begin
      @(posedge clk);
    end
  endtask

  // Full rate in order on line A, one message a cycle
  task automatic case_in_order_full_rate();
    start_case("in_order_full_rate");
    open_session(64'd1, 64'd1, NO_LIMIT);
    for (int index = 0; index < 2000; index++) begin
      send(INPUT_A, seq_t'(1 + index), cycle + 4 + index);
    end
    settle(QUIET_LIMIT);
    if (longest_streak < 2000) begin
      fail($sformatf("in-order traffic left bubbles, longest run %0d beats", longest_streak));
    end
    if (worst_latency > LATENCY_LIMIT) begin
      fail($sformatf("head to egress push took %0d cycles", worst_latency));
    end
    $display("FIGURES in_order_beats=%0d longest_run=%0d head_to_push_cycles=%0d", pushes,
             longest_streak, worst_latency);
    close_session("in_order_full_rate", 1'b0, 64'd2001);
  endtask

  // Both lines at full rate with a skew inside the window
  task automatic case_lines_skewed();
    start_case("lines_skewed");
    open_session(64'd1, 64'd1, NO_LIMIT);
    for (int index = 0; index < 1500; index++) begin
      send(INPUT_A, seq_t'(1 + index), cycle + 4 + index);
      send(INPUT_B, seq_t'(1 + index), cycle + 40 + index);
    end
    settle(QUIET_LIMIT);
    close_session("lines_skewed", 1'b0, 64'd1501);
  endtask

  // The same message at A and B in one cycle
  task automatic case_same_message_a_b();
    start_case("same_message_a_b");
    open_session(64'd10, 64'd10, NO_LIMIT);
    expect_strict = 1'b1;
    for (int index = 0; index < 4; index++) begin
      send(INPUT_A, seq_t'(10 + index), cycle + 3 + index);
      send(INPUT_B, seq_t'(10 + index), cycle + 3 + index);
      expect_beat(BEAT_MESSAGE, seq_t'(10 + index), 1);
    end
    settle(QUIET_LIMIT);
    if (advances_by[INPUT_A] != 4 || advances_by[INPUT_B] != 0) begin
      fail("advance sources do not name line A");
    end
    if (duplicate_count != 4 || takes_by[INPUT_A] != 4) begin
      fail(
          $sformatf(
          "%0d duplicates and %0d takes from A, expected 4 each", duplicate_count, takes_by[INPUT_A]
          ));
    end
    close_session("same_message_a_b", 1'b0, 64'd14);
  endtask

  // The same message at a line and the recovery input
  task automatic case_line_and_recovery();
    start_case("line_and_recovery");
    open_session(64'd10, 64'd10, NO_LIMIT);
    expect_strict = 1'b1;
    send(INPUT_RECOVERY, 64'd10, cycle + 3);
    send(INPUT_B, 64'd10, cycle + 3);
    send(INPUT_RECOVERY, 64'd11, cycle + 4);
    send(INPUT_A, 64'd11, cycle + 4);
    offer(INPUT_RECOVERY, EVENT_HEARTBEAT, 64'd50, cycle + 6);
    offer(INPUT_RECOVERY, EVENT_END_OF_SESSION, 64'd60, cycle + 7);
    expect_beat(BEAT_MESSAGE, 64'd10, 1);
    expect_beat(BEAT_MESSAGE, 64'd11, 1);
    settle(QUIET_LIMIT);
    if (window_bus.highest != 64'd12 || window_bus.end_valid) begin
      fail("a recovery heartbeat or end of session took effect");
    end
    if (duplicate_count != 2 || takes_by[INPUT_RECOVERY] != 0) begin
      fail($sformatf(
           "%0d duplicates and %0d takes from recovery, expected 2 and 0",
           duplicate_count,
           takes_by[INPUT_RECOVERY]
           ));
    end
    close_session("line_and_recovery", 1'b0, 64'd12);
  endtask

  // FR-2: message 100 lands while the loss of 100 to 104 is decided
  task automatic case_write_during_jump(input int offset);
    longint decided;
    longint carried_out;
    string  name;
    name = $sformatf("write_during_jump_%0d", offset + 2);
    start_case(name);
    auto_loss = 1'b0;
    open_session(64'd100, 64'd100, NO_LIMIT);
    send(INPUT_A, 64'd105, cycle + 2);
    decided = cycle + 8;
    send(INPUT_RECOVERY, 64'd100, decided + offset);
    while (cycle < decided - 2) begin
      @(posedge clk);
    end
    if (loss_bus.gap_end != 64'd105 || !loss_bus.stall) begin
      fail($sformatf("gap end %0d during the stall, expected 105", loss_bus.gap_end));
    end
    request_loss(1'b0, NO_LIMIT);
    wait_for_loss();
    decided = loss_raised_cycle;
    carried_out = loss_ready_cycle;
    auto_loss = 1'b1;
    settle(QUIET_LIMIT);
    if (!presented.exists(64'd100)) begin
      fail("message 100 never reached its head");
    end else begin
      $display("  message 100 at its head %0d cycles after the decision, the loss ended after %0d",
               presented[64'd100] - decided, carried_out - decided);
      if (presented[64'd100] <= carried_out
          && !(gaps.size() == 1 && gaps[0].first == 64'd101 && gaps[0].last == 64'd104)) begin
        fail("message 100 taken during the loss did not shorten the gap");
      end
      if (presented[64'd100] > carried_out
          && !(gaps.size() == 1 && gaps[0].first == 64'd100 && gaps[0].last == 64'd104)) begin
        fail("message 100 after the loss was not a late answer");
      end
    end
    close_session(name, 1'b0, 64'd106);
  endtask

  // Rule 4: a write above E during the search shortens the jump
  task automatic case_write_during_search(input int offset);
    longint decided;
    longint carried_out;
    string  name;
    name = $sformatf("write_during_search_%0d", offset + 2);
    start_case(name);
    auto_loss = 1'b0;
    open_session(64'd100, 64'd100, NO_LIMIT);
    send(INPUT_A, 64'd105, cycle + 2);
    decided = cycle + 8;
    send(INPUT_RECOVERY, 64'd102, decided + offset);
    while (cycle < decided - 2) begin
      @(posedge clk);
    end
    request_loss(1'b0, NO_LIMIT);
    wait_for_loss();
    decided = loss_raised_cycle;
    carried_out = loss_ready_cycle;
    auto_loss = 1'b1;
    settle(QUIET_LIMIT);
    if (!presented.exists(64'd102)) begin
      fail("message 102 never reached its head");
    end else begin
      $display("  message 102 at its head %0d cycles after the decision, the loss ended after %0d",
               presented[64'd102] - decided, carried_out - decided);
      if (presented[64'd102] <= carried_out && (gaps.size() == 0 || gaps[0].last != 64'd101)) begin
        fail("message 102 taken during the search did not shorten the gap");
      end
    end
    close_session(name, 1'b0, 64'd106);
  endtask

  // Fail when a gap covers a number that reached its head by the given cycle
  function automatic void check_gaps_spare_presented(input longint carried_out);
    foreach (gaps[index]) begin
      for (seq_t number = gaps[index].first; number <= gaps[index].last; number++) begin
        if (presented.exists(number) && presented[number] <= carried_out) begin
          fail($sformatf(
               "gap [%0d, %0d] covers message %0d, at its head in cycle %0d",
               gaps[index].first,
               gaps[index].last,
               number,
               presented[number]
               ));
        end
      end
    end
  endfunction

  // Model case P8: a recovery message reaches its head around a loss commit
  task automatic case_head_at_commit(input int offset);
    longint decided;
    longint carried_out;
    string  name;
    name = $sformatf("head_at_commit_%0d", offset + 1);
    start_case(name);
    auto_loss = 1'b0;
    open_session(64'd1, 64'd1, NO_LIMIT);
    send(INPUT_B, 64'd2, cycle + 2);
    decided = cycle + 8;
    send(INPUT_RECOVERY, 64'd1, decided + offset);
    while (cycle < decided - 2) begin
      @(posedge clk);
    end
    request_loss(1'b0, NO_LIMIT);
    wait_for_loss();
    decided = loss_raised_cycle;
    carried_out = loss_ready_cycle;
    auto_loss = 1'b1;
    settle(QUIET_LIMIT);
    if (!presented.exists(64'd1)) begin
      fail("message 1 never reached its head");
    end else begin
      $display("  message 1 at its head %0d cycles after the decision, the loss ended after %0d",
               presented[64'd1] - decided, carried_out - decided);
      check_gaps_spare_presented(carried_out);
      if (presented[64'd1] <= carried_out && gaps.size() != 0) begin
        fail("message 1 at its head before the loss ended, yet a gap was sent");
      end
    end
    close_session(name, 1'b0, 64'd3);
  endtask

  // Two recovery takes on either side of the cycle before the commit
  task automatic case_takes_around_commit(input int offset);
    longint decided;
    longint carried_out;
    string  name;
    name = $sformatf("takes_around_commit_%0d", offset + 1);
    start_case(name);
    auto_loss = 1'b0;
    open_session(64'd1, 64'd1, NO_LIMIT);
    send(INPUT_A, 64'd6, cycle + 2);
    decided = cycle + 8;
    send(INPUT_RECOVERY, 64'd3, decided + offset);
    send(INPUT_RECOVERY, 64'd2, decided + offset + 1);
    while (cycle < decided - 2) begin
      @(posedge clk);
    end
    request_loss(1'b0, NO_LIMIT);
    wait_for_loss();
    decided = loss_raised_cycle;
    carried_out = loss_ready_cycle;
    auto_loss = 1'b1;
    settle(QUIET_LIMIT);
    if (!presented.exists(64'd2) || !presented.exists(64'd3)) begin
      fail("messages 2 and 3 never reached their heads");
    end else begin
      $display(
          "  messages 3 and 2 at their heads %0d and %0d cycles after the decision, the loss ended after %0d",
          presented[64'd3] - decided, presented[64'd2] - decided, carried_out - decided);
      check_gaps_spare_presented(carried_out);
    end
    close_session(name, 1'b0, 64'd7);
  endtask

  // Model case P9: a message at or above the jump's end reaches its head in
  // every commit cycle, either new on line A or a recovery copy of 3
  task automatic case_arrival_beyond_gap(input bit copies, input int phase);
    longint decided;
    string  name;
    name = $sformatf("%s_beyond_gap_at_commit_%0d", copies ? "copy" : "line", phase);
    start_case(name);
    auto_loss = 1'b0;
    open_session(64'd1, 64'd1, NO_LIMIT);
    expect_strict = 1'b1;
    send(INPUT_A, 64'd1, cycle + 2);
    send(INPUT_B, 64'd3, cycle + 3);
    expect_beat(BEAT_MESSAGE, 64'd1, 1);
    expect_beat(BEAT_GAP, 64'd2, 1);
    expect_beat(BEAT_MESSAGE, 64'd3, 1);
    decided = cycle + 10;
    for (int index = 0; index < ARRIVALS; index++) begin
      if (copies) begin
        send(INPUT_RECOVERY, 64'd3, decided + phase + COMMIT_PERIOD * index);
      end else begin
        send(INPUT_A, seq_t'(4 + index), decided + phase + COMMIT_PERIOD * index);
        expect_beat(BEAT_MESSAGE, seq_t'(4 + index), 1);
      end
    end
    while (cycle < decided - 2) begin
      @(posedge clk);
    end
    request_loss(1'b0, NO_LIMIT);
    wait_for_loss();
    auto_loss = 1'b1;
    settle(QUIET_LIMIT);
    if (gaps.size() != 1) begin
      fail($sformatf("%0d gap beats, expected 1", gaps.size()));
    end else begin
      $display("  gap beat %0d cycles after the decision", gaps[0].cycle - loss_raised_cycle);
      if (gaps[0].cycle - loss_raised_cycle > LOSS_TO_GAP_LIMIT) begin
        fail($sformatf(
             "gap beat %0d cycles after the decision, at most %0d allowed",
             gaps[0].cycle - loss_raised_cycle,
             LOSS_TO_GAP_LIMIT
             ));
      end
    end
    close_session(name, 1'b0, copies ? 64'd4 : seq_t'(4 + ARRIVALS));
  endtask

  // End of session and a message at or above its number in one cycle
  task automatic case_end_beside_message(input input_e end_line, input input_e message_input,
                                         input int above);
    string name;
    name = $sformatf("end_beside_message_%0d_%0d_%0d", end_line, message_input, above);
    start_case(name);
    open_session(64'd1, 64'd1, 64'd3);
    expect_strict = 1'b1;
    send(end_line, 64'd1, cycle + 2);
    send(end_line, 64'd2, cycle + 3);
    offer(end_line, EVENT_END_OF_SESSION, 64'd3, cycle + 4);
    send(message_input, seq_t'(3 + above), cycle + 4);
    expect_beat(BEAT_MESSAGE, 64'd1, 1);
    expect_beat(BEAT_MESSAGE, 64'd2, 1);
    expect_beat(BEAT_END_OF_SESSION, 64'd3, 0);
    settle(QUIET_LIMIT);
    if (duplicate_count != 1) begin
      fail($sformatf("%0d duplicates, expected the message beside the end", duplicate_count));
    end
    close_session(name, 1'b1, 64'd3);
  endtask

  // End of session below a number already taken: the end moves up to H
  task automatic case_end_after_taken(input longint end_delay);
    string name;
    name = $sformatf("end_after_taken_%0d", end_delay);
    start_case(name);
    open_session(64'd1, 64'd1, 64'd5);
    expect_strict = 1'b1;
    stall_wait = 4;
    send(INPUT_A, 64'd1, cycle + 2);
    send(INPUT_A, 64'd2, cycle + 3);
    send(INPUT_B, 64'd4, cycle + 4);
    offer(INPUT_A, EVENT_END_OF_SESSION, 64'd3, cycle + end_delay);
    expect_beat(BEAT_MESSAGE, 64'd1, 1);
    expect_beat(BEAT_MESSAGE, 64'd2, 1);
    expect_beat(BEAT_GAP, 64'd3, 1);
    expect_beat(BEAT_MESSAGE, 64'd4, 1);
    expect_beat(BEAT_END_OF_SESSION, 64'd5, 0);
    settle(QUIET_LIMIT);
    close_session(name, 1'b1, 64'd5);
  endtask

  // A loss jumps while line A streams above the gap at full rate
  task automatic case_jump_full_rate();
    longint first_at;
    start_case("jump_full_rate");
    open_session(64'd1, 64'd1, NO_LIMIT);
    expect_strict = 1'b1;
    stall_wait = 4;
    first_at = cycle + 4;
    for (int number = 1; number <= 400; number++) begin
      if (number == 11 || number == 12) begin
        continue;
      end
      send(INPUT_A, seq_t'(number), first_at + longint'(number < 11 ? number : number - 2));
      if (number == 13) begin
        expect_beat(BEAT_GAP, 64'd11, 2);
      end
      expect_beat(BEAT_MESSAGE, seq_t'(number), 1);
    end
    settle(QUIET_LIMIT);
    if (gaps.size() != 1) begin
      fail($sformatf("%0d gap beats, expected 1", gaps.size()));
    end
    close_session("jump_full_rate", 1'b0, 64'd401);
  endtask

  // FR-1: E = 1,000, 1,000 to 1,545 lost, 1,546 held beyond the window forces
  // the loss of 1,000 to 1,546 - WINDOW/2
  task automatic case_held_beyond_window();
    start_case("held_beyond_window");
    open_session(64'd1000, 64'd1000, NO_LIMIT);
    expect_strict = 1'b1;
    stall_wait = 1_000_000;
    send(INPUT_A, 64'd1546, cycle + 3);
    send(INPUT_B, 64'd1546, cycle + 5);
    expect_beat(BEAT_GAP, 64'd1000, 547 - FORCED_ROOM);
    expect_beat(BEAT_GAP, 64'd1547 - 64'(FORCED_ROOM), FORCED_ROOM - 1);
    expect_beat(BEAT_MESSAGE, 64'd1546, 1);
    repeat (4) @(posedge clk);
    if (!loss_bus.held_valid || loss_bus.held_sequence != 64'd1546 || window_bus.highest != 64'd1547) begin
      fail("message 1546 not held with H at 1547");
    end
    repeat (10) @(posedge clk);
    stall_wait = 20;
    settle(QUIET_LIMIT);
    if (forced_beats != 1) begin
      fail($sformatf("%0d forced gap beats, expected 1", forced_beats));
    end
    close_session("held_beyond_window", 1'b0, 64'd1547);
  endtask

  // A heartbeat raises H and the tail is declared lost
  task automatic case_heartbeat_raises_highest();
    start_case("heartbeat_raises_highest");
    open_session(64'd1, 64'd1, NO_LIMIT);
    expect_strict = 1'b1;
    send(INPUT_A, 64'd1, cycle + 3);
    offer(INPUT_B, EVENT_HEARTBEAT, 64'd10, cycle + 6);
    expect_beat(BEAT_MESSAGE, 64'd1, 1);
    expect_beat(BEAT_GAP, 64'd2, 8);
    settle(QUIET_LIMIT);
    send(INPUT_A, 64'd10, cycle + 2);
    expect_beat(BEAT_MESSAGE, 64'd10, 1);
    settle(QUIET_LIMIT);
    close_session("heartbeat_raises_highest", 1'b0, 64'd11);
  endtask

  // FR-3: end of session at 1,005 with 1,000 to 1,004 pending
  task automatic case_end_with_gap_pending();
    start_case("end_with_gap_pending");
    open_session(64'd1000, 64'd1000, 64'd1005);
    expect_strict = 1'b1;
    offer(INPUT_A, EVENT_END_OF_SESSION, 64'd1005, cycle + 3);
    send(INPUT_B, 64'd1005, cycle + 60);
    expect_beat(BEAT_GAP, 64'd1000, 5);
    expect_beat(BEAT_END_OF_SESSION, 64'd1005, 0);
    settle(QUIET_LIMIT);
    if (!status_bus.ended || !loss_bus.ended) begin
      fail("ended not reported");
    end
    close_session("end_with_gap_pending", 1'b1, 64'd1005);
  endtask

  // A gap longer than the count field
  task automatic case_long_gap();
    start_case("long_gap");
    open_session(64'd1, 64'd1, NO_LIMIT);
    expect_strict = 1'b1;
    offer(INPUT_A, EVENT_HEARTBEAT, 64'd200_001, cycle + 3);
    expect_beat(BEAT_GAP, 64'd1, GAP_LIMIT);
    expect_beat(BEAT_GAP, 64'd1 + 64'(GAP_LIMIT), GAP_LIMIT);
    expect_beat(BEAT_GAP, 64'd1 + 64'(2 * GAP_LIMIT), GAP_LIMIT);
    expect_beat(BEAT_GAP, 64'd1 + 64'(3 * GAP_LIMIT), 200_000 - 3 * GAP_LIMIT);
    settle(QUIET_LIMIT);
    send(INPUT_B, 64'd200_001, cycle + 2);
    expect_beat(BEAT_MESSAGE, 64'd200_001, 1);
    settle(QUIET_LIMIT);
    close_session("long_gap", 1'b0, 64'd200_002);
  endtask

  // A backlog of the window drains at one beat a cycle
  task automatic case_backlog_drain();
    start_case("backlog_drain");
    open_session(64'd1, 64'd1, NO_LIMIT);
    auto_loss = 1'b0;
    for (int index = 0; index < 500; index++) begin
      send(INPUT_A, seq_t'(2 + index), cycle + 3 + index);
    end
    repeat (520) @(posedge clk);
    if (status_bus.occupancy != 500) begin
      fail($sformatf("occupancy %0d, expected 500", status_bus.occupancy));
    end
    send(INPUT_B, 64'd1, cycle + 1);
    settle(QUIET_LIMIT);
    if (longest_streak < 501) begin
      fail($sformatf("backlog drained with bubbles, longest run %0d", longest_streak));
    end
    $display("FIGURES backlog_run=%0d", longest_streak);
    close_session("backlog_drain", 1'b0, 64'd502);
  endtask

  // Rule 3: the drain reads E from the landing write
  task automatic case_read_from_landing_write();
    start_case("read_from_landing_write");
    open_session(64'd1, 64'd1, NO_LIMIT);
    expect_strict = 1'b1;
    send(INPUT_B, 64'd2, cycle + 2);
    send(INPUT_A, 64'd1, cycle + 5);
    send(INPUT_A, 64'd3, cycle + 6);
    send(INPUT_A, 64'd4, cycle + 7);
    for (int index = 1; index <= 4; index++) begin
      expect_beat(BEAT_MESSAGE, seq_t'(index), 1);
    end
    settle(QUIET_LIMIT);
    close_session("read_from_landing_write", 1'b0, 64'd5);
  endtask

  // Rule 6: E + WINDOW takes the slot that the read of E frees
  task automatic case_slot_reuse();
    start_case("slot_reuse");
    auto_loss = 1'b0;
    open_session(64'd1, 64'd1, NO_LIMIT);
    for (int index = 2; index <= WINDOW; index++) begin
      send(INPUT_A, seq_t'(index), cycle + 2 + index);
    end
    send(INPUT_A, seq_t'(WINDOW + 2), cycle + WINDOW + 3);
    send(INPUT_B, 64'd1, cycle + WINDOW + 20);
    repeat (WINDOW + 10) @(posedge clk);
    if (!loss_bus.held_valid || loss_bus.held_sequence != seq_t'(WINDOW + 2)) begin
      fail("E + WINDOW + 1 not held");
    end
    repeat (40) @(posedge clk);
    auto_loss = 1'b1;
    settle(QUIET_LIMIT);
    if (gaps.size() != 1 || gaps[0].first != seq_t'(WINDOW + 1) || gaps[0].last != seq_t'(WINDOW + 1)) begin
      fail("slot reuse lost a message");
    end
    close_session("slot_reuse", 1'b0, seq_t'(WINDOW + 3));
  endtask

  // Lead note (a): a plain loss stops short of a held message
  task automatic case_plain_loss_bounded_by_held();
    start_case("plain_loss_bounded_by_held");
    auto_loss = 1'b0;
    open_session(64'd1, 64'd1, NO_LIMIT);
    expect_strict = 1'b1;
    send(INPUT_A, seq_t'(WINDOW + 2), cycle + 2);
    repeat (6) @(posedge clk);
    request_loss(1'b0, NO_LIMIT);
    expect_beat(BEAT_GAP, 64'd1, WINDOW + 2 - FORCED_ROOM);
    wait_for_loss();
    repeat (6) @(posedge clk);
    request_loss(1'b0, NO_LIMIT);
    expect_beat(BEAT_GAP, seq_t'(WINDOW + 3 - FORCED_ROOM), FORCED_ROOM - 1);
    expect_beat(BEAT_MESSAGE, seq_t'(WINDOW + 2), 1);
    wait_for_loss();
    settle(QUIET_LIMIT);
    close_session("plain_loss_bounded_by_held", 1'b0, seq_t'(WINDOW + 3));
  endtask

  // Rule 5 and lead note (a): a plain loss is bounded by a waiting head
  // Shift every number so that the borrows of the arbiter's subtracts cross a
  // 16-bit or 32-bit part.
  task automatic case_loss_bounded_by_head(input string name, input seq_t shift);
    start_case(name);
    auto_loss = 1'b0;
    open_session(shift + 64'd1, shift + 64'd1, NO_LIMIT);
    expect_strict = 1'b1;
    ready_percent = 100;
    send(INPUT_A, shift + 64'd8, cycle + 2);
    repeat (6) @(posedge clk);
    request_loss(1'b0, NO_LIMIT);
    send(INPUT_B, shift + 64'd4, cycle + 3);
    send(INPUT_B, shift + seq_t'(3 + WINDOW), cycle + 3);
    expect_beat(BEAT_GAP, shift + 64'd1, 3);
    expect_beat(BEAT_MESSAGE, shift + 64'd4, 1);
    wait_for_loss();
    repeat (10) @(posedge clk);
    request_loss(1'b0, NO_LIMIT);
    wait_for_loss();
    expect_beat(BEAT_GAP, shift + 64'd5, 3);
    expect_beat(BEAT_MESSAGE, shift + 64'd8, 1);
    auto_loss = 1'b1;
    expect_beat(BEAT_GAP, shift + 64'd9, WINDOW - 6);
    expect_beat(BEAT_MESSAGE, shift + seq_t'(3 + WINDOW), 1);
    settle(QUIET_LIMIT);
    close_session(name, 1'b0, shift + seq_t'(4 + WINDOW));
  endtask

  // Lead note (b): no stall while a head carries E, the loss is empty
  task automatic case_loss_with_head_at_expected();
    start_case("loss_with_head_at_expected");
    auto_loss = 1'b0;
    open_session(64'd1, 64'd1, NO_LIMIT);
    expect_strict = 1'b1;
    send(INPUT_A, 64'd3, cycle + 2);
    repeat (6) @(posedge clk);
    send(INPUT_B, 64'd1, cycle + 1);
    request_loss(1'b0, NO_LIMIT);
    expect_beat(BEAT_MESSAGE, 64'd1, 1);
    wait_for_loss();
    repeat (6) @(posedge clk);
    if (gaps.size() != 0) begin
      fail("loss with E at a head sent a gap");
    end
    send(INPUT_B, 64'd2, cycle + 1);
    expect_beat(BEAT_MESSAGE, 64'd2, 1);
    expect_beat(BEAT_MESSAGE, 64'd3, 1);
    settle(QUIET_LIMIT);
    close_session("loss_with_head_at_expected", 1'b0, 64'd4);
  endtask

  // Nothing is forced while the window holds E and the egress is stalled
  task automatic case_forced_with_egress_stalled();
    start_case("forced_with_egress_stalled");
    open_session(64'd1, 64'd1, NO_LIMIT);
    ready_percent = 0;
    for (int index = 1; index <= WINDOW + 40; index++) begin
      send(INPUT_A, seq_t'(index), cycle + 2 + index);
    end
    repeat (WINDOW + 200) @(posedge clk);
    if (gaps.size() != 0) begin
      fail("forced loss while the window holds E");
    end
    ready_percent = 100;
    settle(QUIET_LIMIT);
    if (gaps.size() != 0) begin
      fail("gap in a complete sequence");
    end
    close_session("forced_with_egress_stalled", 1'b0, seq_t'(WINDOW + 41));
  endtask

  // Lead note (c) and START_SEQ zero: the first event of A or B starts the feed
  task automatic case_start_from_line(input event_kind_e kind);
    string name;
    name = $sformatf("start_from_line_kind_%0d", kind);
    start_case(name);
    open_session(64'd0, 64'd500, (kind == EVENT_END_OF_SESSION) ? 64'd500 : NO_LIMIT);
    expect_strict = 1'b1;
    send(INPUT_RECOVERY, 64'd7, cycle + 1);
    repeat (4) @(posedge clk);
    if (window_bus.started) begin
      fail("the recovery input started the feed");
    end
    offer(INPUT_B, kind, 64'd500, cycle + 1);
    if (kind == EVENT_END_OF_SESSION) begin
      expect_beat(BEAT_END_OF_SESSION, 64'd500, 0);
      settle(QUIET_LIMIT);
      close_session(name, 1'b1, 64'd500);
    end else begin
      if (kind == EVENT_HEARTBEAT) begin
        send(INPUT_A, 64'd500, cycle + 6);
      end
      expect_beat(BEAT_MESSAGE, 64'd500, 1);
      send(INPUT_A, 64'd501, cycle + 7);
      expect_beat(BEAT_MESSAGE, 64'd501, 1);
      settle(QUIET_LIMIT);
      close_session(name, 1'b0, 64'd502);
    end
  endtask

  // Both lines show their first event in one cycle, B lower
  task automatic case_start_both_lines(input bit b_lower);
    string name;
    seq_t  low;
    seq_t  high;
    name = b_lower ? "start_both_lines_b_lower" : "start_both_lines_a_lower";
    start_case(name);
    low  = 64'd598;
    high = 64'd600;
    open_session(64'd0, low, NO_LIMIT);
    expect_strict = 1'b1;
    send(b_lower ? INPUT_B : INPUT_A, low, cycle + 3);
    send(b_lower ? INPUT_A : INPUT_B, high, cycle + 3);
    send(b_lower ? INPUT_B : INPUT_A, low + 1, cycle + 4);
    expect_beat(BEAT_MESSAGE, low, 1);
    expect_beat(BEAT_MESSAGE, low + 1, 1);
    expect_beat(BEAT_MESSAGE, high, 1);
    settle(QUIET_LIMIT);
    close_session(name, 1'b0, high + 1);
  endtask

  // An answer after its range was declared lost is a duplicate
  task automatic case_late_answer();
    start_case("late_answer");
    open_session(64'd1, 64'd1, NO_LIMIT);
    expect_strict = 1'b1;
    send(INPUT_A, 64'd3, cycle + 2);
    expect_beat(BEAT_GAP, 64'd1, 2);
    expect_beat(BEAT_MESSAGE, 64'd3, 1);
    settle(QUIET_LIMIT);
    send(INPUT_RECOVERY, 64'd1, cycle + 1);
    send(INPUT_RECOVERY, 64'd2, cycle + 2);
    settle(QUIET_LIMIT);
    if (duplicate_count != 2) begin
      fail("late answers not dropped as duplicates");
    end
    close_session("late_answer", 1'b0, 64'd4);
  endtask

  // Disable in mid-traffic and start again
  task automatic case_disable_mid_traffic();
    start_case("disable_mid_traffic");
    open_session(64'd1, 64'd1, NO_LIMIT);
    ready_percent = 30;
    for (int index = 0; index < 300; index++) begin
      send(INPUT_A, seq_t'(1 + (index ^ 1)), cycle + 2 + index);
    end
    repeat (200) @(posedge clk);
    config_bus.settings.enable = 1'b0;
    @(posedge clk);
    for (int index = 0; index < STREAMS; index++) begin
      pending[index].delete();
    end
    repeat (2) @(posedge clk);
    if (window_bus.started || status_bus.occupancy != 0 || window_bus.present != '0
        || loss_bus.held_valid || window_bus.highest != '0 || loss_bus.gap_end != '0) begin
      fail("disable left feed state behind");
    end
    ready_percent = 100;
    settle(QUIET_LIMIT);
    taken.delete();
    session_open = 1'b0;
    finish_case("disable_mid_traffic");
    start_case("enable_after_disable");
    open_session(64'd5000, 64'd5000, NO_LIMIT);
    for (int index = 0; index < 50; index++) begin
      send(INPUT_B, seq_t'(5000 + index), cycle + 2 + index);
    end
    settle(QUIET_LIMIT);
    close_session("enable_after_disable", 1'b0, 64'd5050);
  endtask

  // Reset in mid-traffic, then traffic from the first cycle after it
  task automatic case_reset_mid_traffic();
    start_case("reset_mid_traffic");
    open_session(64'd1, 64'd1, NO_LIMIT);
    ready_percent = 50;
    for (int index = 0; index < 400; index++) begin
      send(index % 3 == 0 ? INPUT_B : INPUT_A, seq_t'(1 + (index ^ 2)), cycle + 2 + index);
    end
    repeat (150) @(posedge clk);
    session_open = 1'b0;
    reset_dut();
    if (window_bus.started || status_bus.occupancy != 0 || loss_bus.held_valid || egress_bus.push) begin
      fail("reset left feed state behind");
    end
    taken.delete();
    finish_case("reset_mid_traffic");
    start_case("first_cycle_after_reset");
    rst_n = 1'b0;
    config_bus.settings.start_sequence = 64'd77;
    config_bus.settings.enable = 1'b1;
    taken.delete();
    drops.delete();
    gaps.delete();
    presented.delete();
    out_next = 64'd77;
    end_sent = 1'b0;
    end_number = NO_LIMIT;
    session_open = 1'b1;
    send(INPUT_A, 64'd77, cycle + 1);
    send(INPUT_A, 64'd78, cycle + 2);
    @(posedge clk);
    rst_n = 1'b1;
    expect_beat(BEAT_MESSAGE, 64'd77, 1);
    expect_beat(BEAT_MESSAGE, 64'd78, 1);
    settle(QUIET_LIMIT);
    close_session("first_cycle_after_reset", 1'b0, 64'd79);
  endtask

  // Random lines, answers, losses and backpressure
  task automatic case_random(input int messages, input int skew, input int loss_percent,
                             input int ready, input int answer_percent);
    string name;
    longint base;
    seq_t first;
    int losses_before;
    int forced_before;
    name = $sformatf("random_skew%0d_loss%0d_ready%0d", skew, loss_percent, ready);
    start_case(name);
    first = 64'd1 + 64'($urandom_range(1000));
    open_session(first, first, first + 64'(messages));
    ready_percent = ready;
    stall_wait = 10 + $urandom_range(60);
    base = cycle + 2;
    for (int line = 0; line < 2; line++) begin
      longint at;
      at = base + ((line == 1) ? skew : 0);
      for (int index = 0; index < messages; index++) begin
        at += $urandom_range(2);
        if ($urandom_range(99) >= loss_percent) begin
          send(input_e'(line), first + 64'(index), at);
        end else if ($urandom_range(99) < answer_percent) begin
          send(INPUT_RECOVERY, first + 64'(index), base + 64'(index) + 64'($urandom_range(400)));
        end
        if ($urandom_range(99) < 2) begin
          offer(input_e'(line), EVENT_HEARTBEAT, first + 64'(index + 1), at);
        end
      end
      offer(input_e'(line), EVENT_END_OF_SESSION, first + 64'(messages), at + 1);
    end
    pending[INPUT_RECOVERY].sort(item) with (item.at);
    losses_before = losses_done;
    forced_before = losses_forced;
    settle(400_000);
    $display("  %0d losses accepted, %0d of them forced", losses_done - losses_before,
             losses_forced - forced_before);
    close_session(name, 1'b1, first + 64'(messages));
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    $display("feed core unit test, seed %0d, window %0d", seed, WINDOW);
    cycle = 0;
    tests_passed = 0;
    tests_failed = 0;
    errors = 0;
    pushes = 0;
    last_push_cycle = -10;
    session_open = 1'b0;
    losses_done = 0;
    losses_forced = 0;
    auto_loss = 1'b1;
    stall_wait = 20;
    ready_percent = 100;
    manual_request = 1'b0;
    head_valid = '0;
    reset_dut();

    case_in_order_full_rate();
    case_lines_skewed();
    case_same_message_a_b();
    case_line_and_recovery();
    for (int offset = -2; offset <= 7; offset++) begin
      case_write_during_jump(offset);
    end
    for (int offset = -2; offset <= 7; offset++) begin
      case_write_during_search(offset);
    end
    for (int offset = -1; offset <= 6; offset++) begin
      case_head_at_commit(offset);
    end
    for (int offset = -1; offset <= 5; offset++) begin
      case_takes_around_commit(offset);
    end
    for (int phase = 0; phase < COMMIT_PERIOD; phase++) begin
      case_arrival_beyond_gap(1'b0, phase);
      case_arrival_beyond_gap(1'b1, phase);
    end
    case_jump_full_rate();
    case_held_beyond_window();
    case_heartbeat_raises_highest();
    case_end_with_gap_pending();
    case_long_gap();
    case_backlog_drain();
    case_read_from_landing_write();
    case_slot_reuse();
    case_plain_loss_bounded_by_held();
    case_loss_bounded_by_head("loss_bounded_by_head", 64'd0);
    case_loss_bounded_by_head("loss_bounded_by_head_carry16", 64'd65_532);
    case_loss_bounded_by_head("loss_bounded_by_head_carry32", 64'h0000_0000_ffff_fffc);
    case_loss_with_head_at_expected();
    case_forced_with_egress_stalled();
    case_start_from_line(EVENT_MESSAGE);
    case_start_from_line(EVENT_HEARTBEAT);
    case_start_from_line(EVENT_END_OF_SESSION);
    case_start_both_lines(1'b1);
    case_start_both_lines(1'b0);
    case_late_answer();
    case_disable_mid_traffic();
    case_reset_mid_traffic();
    case_end_beside_message(INPUT_A, INPUT_B, 0);
    case_end_beside_message(INPUT_B, INPUT_A, 0);
    case_end_beside_message(INPUT_A, INPUT_RECOVERY, 1);
    case_end_after_taken(6);
    case_end_after_taken(40);
    case_random(3000, 30, 5, 100, 50);
    case_random(3000, 300, 10, 60, 70);
    case_random(3000, 700, 20, 80, 30);
    case_random(3000, -200, 30, 40, 90);

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $error("feed core unit tests failed");
    end
    $finish;
  end

endmodule
