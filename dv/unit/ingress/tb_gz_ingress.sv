// Venue ingress unit testbench

module tb_gz_ingress;
  import gz_pkg::*;

  localparam int DRAIN_LIMIT = 20000;
  localparam int MAX_REPORTS = 12;

  typedef enum int {
    KIND_HEARTBEAT,
    KIND_REJECT,
    KIND_VALID
  } kind_e;

  typedef struct {
    int due;
    kind_e kind;
    bit gap_ahead;
    bit takes_resync;
    entry_t entry;
    longint unsigned number;
  } flight_t;

  // Clock, reset and time
  logic clk;
  logic rst_n;
  logic [TIME_W-1:0] time_ns;

  // Venue ports
  logic [NUM_VENUES-1:0] venue_tvalid;
  logic [NUM_VENUES-1:0] venue_tready;
  logic [NUM_VENUES-1:0][RECORD_W-1:0] venue_tdata;

  gz_config_if config_bus ();
  gz_state_if state_bus ();
  gz_queue_if queue_bus ();
  gz_event_if event_bus ();

  gz_ingress dut (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .venue_tvalid(venue_tvalid),
      .venue_tready(venue_tready),
      .venue_tdata(venue_tdata),
      .config_bus(config_bus.user),
      .state(state_bus.user),
      .queue(queue_bus.ingress),
      .events(event_bus.ingress)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stimulus settings
  int offer_rate[NUM_VENUES];
  int release_rate;
  int pop_rate;
  logic [NUM_VENUES-1:0] release_enable;
  logic [NUM_VENUES-1:0] pop_enable;
  int time_step_max;
  int forced_pop;
  logic [NUM_VENUES-1:0] resync_request;
  int resync_cycles[NUM_VENUES][$];

  // Venue drivers
  record_t send_queue[NUM_VENUES][$];
  longint unsigned next_sequence[NUM_VENUES];

  // Reference model
  longint unsigned model_expected[NUM_VENUES];
  bit model_known[NUM_VENUES];
  bit model_resync[NUM_VENUES];
  bit model_gap_note[NUM_VENUES];
  bit near_full[NUM_VENUES];
  flight_t in_flight[NUM_VENUES][$];
  entry_t model_queue[NUM_VENUES][$];
  int model_accepted[NUM_VENUES][$];
  int released_unpopped[NUM_VENUES];
  bit head_expected;
  int head_expected_venue;
  entry_t head_expected_entry;
  logic [NUM_VENUES-1:0] previous_unreleased;
  logic [NUM_VENUES-1:0] previous_release;

  // Counts for the running test
  int cycle;
  int test_errors;
  int tests_passed;
  int tests_failed;
  int count_stored[NUM_VENUES];
  int count_dropped[NUM_VENUES];
  int count_rejected[NUM_VENUES];
  int count_heartbeat[NUM_VENUES];
  int count_gap_marked[NUM_VENUES];
  int count_popped[NUM_VENUES];
  int count_link_bypass;
  int count_free_bypass;
  int count_pop_room;
  int count_spill_wait;
  int count_pooled_released;
  int count_pooled_released_late;
  int count_candidate_bypass;
  int watch_venue;
  int pooled_first;
  int pooled_last;
  int checker_failures_at_start;

  // Report a mismatch
  function automatic void fail(string message);
    test_errors++;
    if (test_errors <= MAX_REPORTS) begin
      $display("  ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // Build records
  function automatic record_t make_update(int venue, longint unsigned number, int symbol,
                                          int bid_price, int ask_price, int bid_size, int ask_size);
    record_t record;
    record = '0;
    record.symbol = 32'(symbol);
    record.sequence_number = number;
    record.bid_price = 32'(bid_price);
    record.ask_price = 32'(ask_price);
    record.bid_size = 24'(bid_size);
    record.ask_size = 24'(ask_size);
    record.reserved_flags = 30'($urandom);
    record.reserved_bid_size = 8'($urandom);
    record.reserved_ask_size = 8'(venue);
    return record;
  endfunction

  function automatic record_t make_heartbeat(int venue);
    record_t record;
    record = make_update(venue, 64'($urandom), $urandom, $urandom, $urandom, $urandom, $urandom);
    record.heartbeat = 1'b1;
    record.clear = 1'($urandom);
    return record;
  endfunction

  // Queue records for a venue
  task automatic send(int venue, record_t record);
    send_queue[venue].push_back(record);
  endtask

  // Queue one fixed quote per sequence number
  task automatic send_numbered(int venue, int symbol, longint unsigned numbers[$]);
    foreach (numbers[index]) begin
      send(venue, make_update(venue, numbers[index], symbol, 100, 101, 1, 1));
    end
  endtask

  task automatic send_updates(int venue, int count);
    for (int i = 0; i < count; i++) begin
      int bid;
      bid = 1000 + ($urandom % 1000);
      send(venue, make_update(
           venue,
           next_sequence[venue],
           $urandom % NUM_SYMBOLS,
           bid,
           bid + 1 + ($urandom % 50),
           1 + ($urandom % 500),
           1 + ($urandom % 500)
           ));
      next_sequence[venue]++;
    end
  endtask

  // Classify a beat as the specification does
  function automatic flight_t classify(int venue, record_t record, stamp_t stamp);
    flight_t item;
    bit sets;
    item.due = cycle + RELEASE_DELAY;
    item.gap_ahead = 1'b0;
    item.takes_resync = 1'b0;
    item.number = record.sequence_number;
    item.entry = '0;
    item.entry.stamp = stamp;
    item.entry.clear = record.clear;
    item.entry.bid_size = record.bid_size;
    item.entry.ask_size = record.ask_size;
    item.entry.bid_price = record.bid_price;
    item.entry.ask_price = record.ask_price;
    item.entry.symbol = record.symbol[SYMBOL_W-1:0];
    if (record.heartbeat) begin
      item.kind = KIND_HEARTBEAT;
      return item;
    end
    sets = !model_known[venue] || model_resync[venue];
    item.takes_resync = model_resync[venue];
    if (!sets && (record.sequence_number < model_expected[venue])) begin
      item.kind = KIND_REJECT;
      return item;
    end
    item.gap_ahead = !sets && (record.sequence_number != model_expected[venue]);
    model_expected[venue] = record.sequence_number + 1;
    model_known[venue] = 1'b1;
    model_resync[venue] = 1'b0;
    if (record.symbol >= NUM_SYMBOLS) begin
      item.kind = KIND_REJECT;
    end else if (!record.clear && (record.bid_size != 0) && (record.ask_size != 0)
                 && (record.bid_price >= record.ask_price)) begin
      item.kind = KIND_REJECT;
    end else begin
      item.kind = KIND_VALID;
    end
    return item;
  endfunction

  // Check one venue's events against its beat due now
  task automatic check_events(int venue);
    flight_t item;
    bit accepted;
    bit rejected;
    bit dropped;
    bit gap;
    bit alive;
    bit resynced;
    bit expect_resynced;
    accepted = event_bus.accepted[venue];
    resynced = event_bus.resynced[venue];
    rejected = event_bus.rejected[venue];
    dropped = event_bus.dropped[venue];
    gap = event_bus.gap[venue];
    alive = event_bus.alive[venue];
    if ((in_flight[venue].size() == 0) || (in_flight[venue][0].due != cycle)) begin
      if (accepted || rejected || dropped || gap || alive || resynced) begin
        fail($sformatf("venue %0d event without a beat", venue));
      end
      return;
    end
    item = in_flight[venue].pop_front();
    // A newer request seen while this one is taken up keeps RESYNC waiting
    expect_resynced = item.takes_resync;
    foreach (resync_cycles[venue][i]) begin
      if (resync_cycles[venue][i] == item.due - 2 || resync_cycles[venue][i] == item.due - 1) begin
        expect_resynced = 1'b0;
      end
    end
    if (resynced != expect_resynced) begin
      fail($sformatf("venue %0d resynced %b, expected %b", venue, resynced, expect_resynced));
    end
    case (item.kind)
      KIND_HEARTBEAT: begin
        count_heartbeat[venue]++;
        if (!accepted || rejected || dropped || gap || !alive) begin
          fail($sformatf(
               "venue %0d heartbeat events %b%b%b%b%b",
               venue,
               accepted,
               rejected,
               dropped,
               gap,
               alive
               ));
        end
      end
      KIND_REJECT: begin
        count_rejected[venue]++;
        if (accepted || !rejected || dropped || (gap != item.gap_ahead) || alive) begin
          fail($sformatf(
               "venue %0d rejected record %0d events %b%b%b%b%b",
               venue,
               item.number,
               accepted,
               rejected,
               dropped,
               gap,
               alive
               ));
        end
        model_gap_note[venue] |= item.gap_ahead;
      end
      default: begin
        if (rejected || !alive || (accepted == dropped)) begin
          fail($sformatf(
               "venue %0d valid record %0d events %b%b%b%b%b",
               venue,
               item.number,
               accepted,
               rejected,
               dropped,
               gap,
               alive
               ));
        end else if (dropped) begin
          count_dropped[venue]++;
          if (!gap) begin
            fail($sformatf("venue %0d drop without a gap event", venue));
          end
          if (!near_full[venue]) begin
            fail($sformatf(
                 "venue %0d dropped record %0d with room in its reserved queue", venue, item.number
                 ));
          end
          model_gap_note[venue] = 1'b1;
        end else begin
          bit direct;
          count_stored[venue]++;
          if (gap != item.gap_ahead) begin
            fail($sformatf("venue %0d gap event %b, expected %b", venue, gap, item.gap_ahead));
          end
          direct = !near_full[venue] && (model_queue[venue].size() < RESERVED_DEPTH - 1)
              && (released_unpopped[venue] == model_queue[venue].size());
          item.entry.gap = item.gap_ahead || model_gap_note[venue];
          count_gap_marked[venue] += item.entry.gap;
          model_gap_note[venue] = 1'b0;
          model_queue[venue].push_back(item.entry);
          model_accepted[venue].push_back(item.due - RELEASE_DELAY);
          if (model_queue[venue].size() >= RESERVED_DEPTH - 1) begin
            near_full[venue] = 1'b1;
          end
          // An entry with nothing older waiting must show exactly RELEASE_DELAY after its beat
          if (direct) begin
            if (!queue_bus.unreleased[venue]) begin
              fail(
                  $sformatf(
                  "venue %0d entry %0d not releasable at t + %0d", venue, item.number, RELEASE_DELAY
                  ));
            end
            if (previous_unreleased[venue] && !previous_release[venue]) begin
              fail(
                  $sformatf(
                  "venue %0d entry %0d releasable before t + %0d", venue, item.number, RELEASE_DELAY
                  ));
            end
          end
        end
      end
    endcase
  endtask

  // Check the outputs of the current cycle
  task automatic observe();
    count_link_bypass += int'(dut.u_pool.link_bypass);
    count_free_bypass += int'(dut.u_pool.free_bypass);
    count_pop_room += int'(queue_bus.pop_valid && dut.u_pool.go_ahead && !dut.u_pool.case_go[0]);
    count_spill_wait += int'((dut.spill_valid & ~dut.spill_grant) != '0);

    if (venue_tready !== {NUM_VENUES{rst_n && state_bus.init_done}}) begin
      fail($sformatf(
           "venue_tready %h with rst_n %b init_done %b", venue_tready, rst_n, state_bus.init_done));
    end
    if (!rst_n) begin
      return;
    end

    // Popped head
    if (head_expected) begin
      if (queue_bus.head_valid !== 1'b1 || queue_bus.head_venue !== venue_t'(head_expected_venue)) begin
        fail($sformatf(
             "head valid %b venue %0d, expected venue %0d",
             queue_bus.head_valid,
             queue_bus.head_venue,
             head_expected_venue
             ));
      end else if (queue_bus.head !== head_expected_entry) begin
        fail($sformatf(
             "venue %0d head %h, expected %h",
             head_expected_venue,
             queue_bus.head,
             head_expected_entry
             ));
      end
    end else if (queue_bus.head_valid !== 1'b0) begin
      fail("head_valid without a pop");
    end
    head_expected = 1'b0;

    // Events, depth and release candidates
    for (int v = 0; v < NUM_VENUES; v++) begin
      int waiting;
      check_events(v);
      if (event_bus.depth[v] !== DEPTH_W'(model_queue[v].size())) begin
        fail($sformatf(
             "venue %0d depth %0d, expected %0d", v, event_bus.depth[v], model_queue[v].size()));
      end
      waiting = model_queue[v].size() - released_unpopped[v];
      if (queue_bus.unreleased[v] === 1'b1) begin
        if (waiting <= 0) begin
          fail($sformatf("venue %0d unreleased with no stored entry to release", v));
        end else if (queue_bus.release_stamp[v] !== model_queue[v][released_unpopped[v]].stamp) begin
          fail($sformatf(
               "venue %0d release stamp %0d, expected %0d",
               v,
               queue_bus.release_stamp[v],
               model_queue[v][released_unpopped[v]].stamp
               ));
        end
      end else if (queue_bus.unreleased[v] !== 1'b0) begin
        fail($sformatf("venue %0d unreleased unknown", v));
      end
      if (queue_bus.backlogged[v] === 1'b1 && !near_full[v]) begin
        fail($sformatf("venue %0d backlogged without having filled its reserved queue", v));
      end
    end
    previous_unreleased = queue_bus.unreleased;
  endtask

  // Drive the sequencer side and the venue ports for the current cycle
  task automatic drive();
    int candidates[$];
    int chosen;

    // Release tokens
    queue_bus.release_take = '0;
    for (int v = 0; v < NUM_VENUES; v++) begin
      if (rst_n && queue_bus.unreleased[v] && release_enable[v]
          && (($urandom % 100) < release_rate)) begin
        queue_bus.release_take[v] = 1'b1;
      end
    end
    previous_release = queue_bus.release_take;

    // Pop a venue holding a released entry
    queue_bus.pop_valid = 1'b0;
    queue_bus.pop_venue = venue_t'($urandom);
    for (int v = 0; v < NUM_VENUES; v++) begin
      if (rst_n && pop_enable[v] && (released_unpopped[v] > 0)) begin
        candidates.push_back(v);
      end
    end
    chosen = -1;
    if (forced_pop >= 0) begin
      if (released_unpopped[forced_pop] > 0) begin
        chosen = forced_pop;
      end else begin
        fail($sformatf("forced pop of venue %0d with nothing released", forced_pop));
      end
      forced_pop = -1;
    end else if ((candidates.size() > 0) && (($urandom % 100) < pop_rate)) begin
      chosen = candidates[$urandom%candidates.size()];
    end
    if (chosen >= 0) begin
      queue_bus.pop_valid = 1'b1;
      queue_bus.pop_venue = venue_t'(chosen);
      head_expected = 1'b1;
      head_expected_venue = chosen;
      head_expected_entry = model_queue[chosen].pop_front();
      void'(model_accepted[chosen].pop_front());
      released_unpopped[chosen]--;
      count_popped[chosen]++;
      if (model_queue[chosen].size() == 0) begin
        near_full[chosen] = 1'b0;
      end
    end
    for (int v = 0; v < NUM_VENUES; v++) begin
      released_unpopped[v] += int'(queue_bus.release_take[v]);
    end

    // Pulse RESYNC requests
    config_bus.resync = resync_request;
    for (int v = 0; v < NUM_VENUES; v++) begin
      if (resync_request[v] && rst_n) begin
        model_resync[v] = 1'b1;
        resync_cycles[v].push_back(cycle);
        if (resync_cycles[v].size() > 4) begin
          void'(resync_cycles[v].pop_front());
        end
      end
    end
    resync_request = '0;

    // Advance time
    time_ns = time_ns + TIME_W'($urandom % 32'(time_step_max + 1));

    // Offer beats and classify the ones taken
    for (int v = 0; v < NUM_VENUES; v++) begin
      if (!venue_tvalid[v] && (send_queue[v].size() > 0) && (($urandom % 100) < offer_rate[v])) begin
        venue_tvalid[v] = 1'b1;
        venue_tdata[v]  = send_queue[v].pop_front();
      end
    end
  endtask

  // Classify each beat taken and clear its port
  always @(posedge clk) begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      if (venue_tvalid[v] && venue_tready[v]) begin
        in_flight[v].push_back(classify(v, record_t'(venue_tdata[v]), time_ns));
        venue_tvalid[v] <= 1'b0;
      end
    end
  end

  // Run cycles
  task automatic step();
    @(negedge clk);
    cycle++;
    observe();
    drive();
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Forget everything the reset clears
  task automatic flush_model();
    for (int v = 0; v < NUM_VENUES; v++) begin
      model_known[v] = 1'b0;
      model_resync[v] = 1'b0;
      model_gap_note[v] = 1'b0;
      near_full[v] = 1'b0;
      in_flight[v].delete();
      model_queue[v].delete();
      model_accepted[v].delete();
      released_unpopped[v] = 0;
      resync_cycles[v].delete();
    end
    head_expected = 1'b0;
  endtask

  // Reset with traffic possibly still offered
  task automatic apply_reset(int cycles);
    @(negedge clk);
    cycle++;
    observe();
    rst_n = 1'b0;
    flush_model();
    drive();
    repeat (cycles - 1) step();
    @(negedge clk);
    cycle++;
    observe();
    rst_n = 1'b1;
    drive();
  endtask

  // Start a test from reset with default settings
  task automatic start_test(string name);
    $display("test %s", name);
    test_errors = 0;
    checker_failures_at_start = dut.u_ingress_chk.failures;
    for (int v = 0; v < NUM_VENUES; v++) begin
      send_queue[v].delete();
      next_sequence[v] = 64'($urandom) << 8;
      offer_rate[v] = 100;
      count_stored[v] = 0;
      count_dropped[v] = 0;
      count_rejected[v] = 0;
      count_heartbeat[v] = 0;
      count_gap_marked[v] = 0;
      count_popped[v] = 0;
      config_bus.active.pool_limit[v] = POOL_LIMIT_W'(RESET_POOL_LIMIT);
    end
    count_link_bypass = 0;
    count_free_bypass = 0;
    count_pop_room = 0;
    count_spill_wait = 0;
    venue_tvalid = '0;
    release_rate = 0;
    pop_rate = 0;
    release_enable = '1;
    pop_enable = '1;
    forced_pop = -1;
    resync_request = '0;
    time_step_max = 2;
    state_bus.init_done = 1'b1;
    apply_reset(1 + ($urandom % 3));
  endtask

  // Wait for every queued beat to be taken and judged
  task automatic settle();
    int waited;
    waited = 0;
    while (waited < DRAIN_LIMIT) begin
      bit busy;
      busy = 1'b0;
      for (int v = 0; v < NUM_VENUES; v++) begin
        busy |= (send_queue[v].size() > 0) || (in_flight[v].size() > 0) || venue_tvalid[v];
      end
      if (!busy) begin
        return;
      end
      step();
      waited++;
    end
    fail("beats still waiting after the drain limit");
  endtask

  // Release and pop everything, then check nothing is left
  task automatic drain();
    int waited;
    settle();
    release_enable = '1;
    pop_enable = '1;
    release_rate = 100;
    pop_rate = 100;
    waited = 0;
    while (waited < DRAIN_LIMIT) begin
      bit busy;
      busy = 1'b0;
      for (int v = 0; v < NUM_VENUES; v++) begin
        busy |= (model_queue[v].size() > 0) || (event_bus.depth[v] != '0);
      end
      if (!busy) begin
        break;
      end
      step();
      waited++;
    end
    run(4);
    for (int v = 0; v < NUM_VENUES; v++) begin
      if (model_queue[v].size() != 0) begin
        fail($sformatf("venue %0d still holds %0d entries after the drain", v, model_queue[v].size()
             ));
      end
      if (queue_bus.unreleased[v] || queue_bus.backlogged[v]) begin
        fail($sformatf("venue %0d not empty after the drain", v));
      end
    end
  endtask

  // Close a test
  task automatic end_test(string name);
    int checker_failures;
    drain();
    checker_failures = dut.u_ingress_chk.failures - checker_failures_at_start;
    if (checker_failures != 0) begin
      fail($sformatf("%0d checker assertions failed", checker_failures));
    end
    if (test_errors == 0) begin
      tests_passed++;
      $display("  PASS %s", name);
    end else begin
      tests_failed++;
      $display("  FAIL %s (%0d errors)", name, test_errors);
    end
  endtask

  // Compare a count with its expected value
  task automatic expect_count(string what, int venue, int actual, int expected);
    if (actual != expected) begin
      fail($sformatf("venue %0d %s %0d, expected %0d", venue, what, actual, expected));
    end
  endtask

  // Directed tests

  task automatic test_first_cycle_after_reset();
    start_test("first_cycle_after_reset");
    // Beats offered during reset must wait for the first open cycle
    send_updates(1, 3);
    send_updates(9, 1);
    apply_reset(3);
    settle();
    expect_count("stored", 1, count_stored[1], 3);
    expect_count("stored", 9, count_stored[9], 1);
    state_bus.init_done = 1'b0;
    send_updates(2, 2);
    run(5);
    expect_count("stored", 2, count_stored[2], 0);
    state_bus.init_done = 1'b1;
    settle();
    expect_count("stored", 2, count_stored[2], 2);
    end_test("first_cycle_after_reset");
  endtask

  task automatic test_reset_mid_traffic();
    start_test("reset_mid_traffic");
    for (int v = 0; v < NUM_VENUES; v++) begin
      config_bus.active.pool_limit[v] = 10'd100;
      send_updates(v, 60);
    end
    release_rate = 50;
    pop_rate = 30;
    run(40);
    // Reset with the pool and every stage in use, traffic still offered
    apply_reset(1);
    for (int v = 0; v < NUM_VENUES; v++) begin
      send_queue[v].delete();
      send_updates(v, 30);
    end
    run(30);
    apply_reset(2);
    for (int v = 0; v < NUM_VENUES; v++) begin
      send_updates(v, 10);
    end
    end_test("reset_mid_traffic");
  endtask

  task automatic test_sequence_numbers();
    longint unsigned base;
    start_test("sequence_numbers");
    base = 64'd5000;
    send_numbered(2, 7, {base, base + 1, base + 1, base - 3});
    send_numbered(2, 8, {base + 5, base + 6});
    send(2, make_heartbeat(2));
    send_numbered(2, 9, {base + 7, 64'hFFFF_FFFF_FFFF_FFFE, 64'hFFFF_FFFF_FFFF_FFFF});
    settle();
    expect_count("stored", 2, count_stored[2], 7);
    expect_count("rejected", 2, count_rejected[2], 2);
    expect_count("heartbeats", 2, count_heartbeat[2], 1);
    expect_count("gap-marked", 2, count_gap_marked[2], 2);
    end_test("sequence_numbers");
  endtask

  // Numbers whose halves differ in both directions, back to back
  task automatic test_sequence_halves();
    start_test("sequence_halves");
    send_numbered(3, 4, {64'h1_FFFF_FFFE, 64'h1_FFFF_FFFF, 64'h2_0000_0000, 64'h1_FFFF_FFFF,
                         64'h2_0000_0000, 64'h3_0000_0000, 64'h3_0000_0001, 64'h2_FFFF_FFFF,
                         64'h3_0000_0002});
    settle();
    expect_count("stored", 3, count_stored[3], 6);
    expect_count("rejected", 3, count_rejected[3], 3);
    expect_count("gap-marked", 3, count_gap_marked[3], 1);
    end_test("sequence_halves");
  endtask

  task automatic test_cross_and_range();
    start_test("cross_and_range");
    send(5, make_update(5, 1, NUM_SYMBOLS - 1, 10, 20, 5, 5));
    send(5, make_update(5, 2, NUM_SYMBOLS, 10, 20, 5, 5));
    send(5, make_update(5, 3, 32'hFFFF_FFFF, 10, 20, 5, 5));
    send(5, make_update(5, 4, 3, 20, 20, 5, 5));
    send(5, make_update(5, 5, 3, 21, 20, 5, 5));
    send(5, make_update(5, 6, 3, 21, 20, 0, 5));
    send(5, make_update(5, 7, 3, 21, 20, 5, 0));
    begin
      record_t record;
      record = make_update(5, 8, 3, 30, 20, 5, 5);
      record.clear = 1'b1;
      send(5, record);
    end
    // A sequence gap on a rejected record marks the next stored entry
    send(5, make_update(5, 12, NUM_SYMBOLS + 4, 10, 20, 5, 5));
    send(5, make_update(5, 13, 4, 10, 20, 5, 5));
    send(5, make_update(5, 14, 4, 10, 20, 5, 5));
    settle();
    expect_count("stored", 5, count_stored[5], 6);
    expect_count("rejected", 5, count_rejected[5], 5);
    expect_count("gap-marked", 5, count_gap_marked[5], 1);
    end_test("cross_and_range");
  endtask

  task automatic test_equal_stamps();
    start_test("equal_stamps");
    time_step_max = 0;
    for (int v = 0; v < NUM_VENUES; v++) begin
      send_updates(v, 3);
    end
    run(12);
    for (int v = 0; v < NUM_VENUES; v++) begin
      if (!queue_bus.unreleased[v] || queue_bus.release_stamp[v] != queue_bus.release_stamp[0]) begin
        fail($sformatf("venue %0d stamp differs from venue 0", v));
      end
    end
    end_test("equal_stamps");
  endtask

  task automatic test_pool_limit();
    start_test("pool_limit");
    config_bus.active.pool_limit[4] = 10'd5;
    release_rate = 100;
    pop_enable[4] = 1'b0;
    send_updates(4, 30);
    settle();
    run(20);
    expect_count("stored", 4, count_stored[4], RESERVED_DEPTH + 5);
    expect_count("dropped", 4, count_dropped[4], 30 - RESERVED_DEPTH - 5);
    pop_enable[4] = 1'b1;
    pop_rate = 100;
    run(60);
    send_updates(4, 3);
    settle();
    expect_count("gap-marked", 4, count_gap_marked[4], 1);
    end_test("pool_limit");
  endtask

  task automatic test_drop_gap_marker();
    start_test("drop_gap_marker");
    config_bus.active.pool_limit[6] = 10'd0;
    release_rate = 100;
    pop_enable[6] = 1'b0;
    send_updates(6, 20);
    settle();
    expect_count("stored", 6, count_stored[6], RESERVED_DEPTH);
    expect_count("dropped", 6, count_dropped[6], 4);
    pop_enable[6] = 1'b1;
    pop_rate = 100;
    run(40);
    send_updates(6, 2);
    settle();
    expect_count("gap-marked", 6, count_gap_marked[6], 1);
    end_test("drop_gap_marker");
  endtask

  // Fill the pool from venue 0 with nothing popped
  task automatic fill_pool();
    config_bus.active.pool_limit[0] = 10'h3FF;
    pop_enable[0] = 1'b0;
    release_rate = 100;
    send_updates(0, RESERVED_DEPTH + POOL_DEPTH + 5);
    settle();
    run(10);
    expect_count("stored", 0, count_stored[0], RESERVED_DEPTH + POOL_DEPTH + 1);
    expect_count("dropped", 0, count_dropped[0], 4);
    if (dut.u_pool.free_count != 0 || dut.u_pool.free_pending_valid) begin
      fail("pool not full");
    end
  endtask

  task automatic test_spill_waits_newer_arrives();
    start_test("spill_waits_newer_arrives");
    fill_pool();
    // Venue 1 parks an entry in its spill register, then gets room back
    pop_enable[1] = 1'b0;
    send_updates(1, RESERVED_DEPTH + 1);
    settle();
    run(5);
    if (!dut.spill_valid[1]) begin
      fail("venue 1 spill register empty");
    end
    forced_pop = 1;
    step();
    run(2);
    // Newer entries must not pass the waiting one
    send_updates(1, 3);
    settle();
    expect_count("stored", 1, count_stored[1], RESERVED_DEPTH + 1);
    expect_count("dropped", 1, count_dropped[1], 3);
    end_test("spill_waits_newer_arrives");
  endtask

  task automatic test_one_entry_list();
    int hits;
    hits = 0;
    for (int offset = 0; offset < 7; offset++) begin
      string name;
      name = $sformatf("one_entry_list_offset_%0d", offset);
      start_test(name);
      pop_enable[3] = 1'b0;
      pop_enable[8] = 1'b0;
      release_rate  = 100;
      send_updates(3, RESERVED_DEPTH + 1);
      settle();
      // Place another venue's entry between the two, so that the stale link
      // word of the lone entry does not already point at the appended one
      send_updates(8, RESERVED_DEPTH + 1);
      settle();
      run(6);
      // Pop so the refill of the lone pool entry meets the append of the next beat
      send_updates(3, 1);
      run(offset);
      forced_pop = 3;
      run(8);
      $display("  link bypass taken %0d times", count_link_bypass);
      hits += count_link_bypass;
      end_test(name);
    end
    if (hits == 0) begin
      $display("  FAIL one_entry_list: no offset hit the link bypass");
      tests_failed++;
    end
  endtask

  task automatic test_last_refill_meets_arrival();
    for (int offset = 0; offset < 4; offset++) begin
      string name;
      name = $sformatf("last_refill_meets_arrival_offset_%0d", offset);
      start_test(name);
      pop_enable[10] = 1'b0;
      release_rate   = 100;
      send_updates(10, RESERVED_DEPTH + 1);
      settle();
      run(6);
      // Two pops leave room beside the refill of the last pool entry, so a new
      // beat can reach placement while that refill is still in flight
      send_updates(10, 2);
      run(offset);
      forced_pop = 10;
      step();
      forced_pop = 10;
      run(8);
      end_test(name);
    end
  endtask

  // Step and check the key choice of each release of the watched venue
  task automatic step_watching();
    int index;
    bit overflow_empty;
    bit pooled;
    step();
    if (!rst_n || !queue_bus.release_take[watch_venue]) begin
      return;
    end
    index = count_popped[watch_venue] + released_unpopped[watch_venue] - 1;
    pooled = (index >= pooled_first) && (index <= pooled_last);
    overflow_empty = (dut.pool_count[watch_venue] == '0) && !dut.spill_valid[watch_venue];
    if (pooled) begin
      count_pooled_released++;
      count_pooled_released_late += int'(overflow_empty);
      if (queue_bus.backlogged[watch_venue] !== 1'b1) begin
        fail($sformatf(
             "venue %0d released refilled entry %0d without backlogged", watch_venue, index));
      end
    end else if (overflow_empty && (queue_bus.backlogged[watch_venue] !== 1'b0)) begin
      fail($sformatf("venue %0d released direct entry %0d with backlogged", watch_venue, index));
    end
  endtask

  task automatic run_watching(int cycles);
    repeat (cycles) step_watching();
  endtask

  // Count candidate loads that take a refill landing in the same cycle
  always @(posedge clk) begin
    if (dut.g_venue[12].u_reserved.release_take && dut.g_venue[12].u_reserved.land_valid
        && (dut.g_venue[12].u_reserved.landed_pointer == dut.g_venue[12].u_reserved.release_after)) begin
      count_candidate_bypass++;
    end
  end

  // Prepare venue 12 with entries in the pool and its reserved queue released
  task automatic park_in_pool(int pooled);
    watch_venue = 12;
    pooled_first = RESERVED_DEPTH;
    pooled_last = RESERVED_DEPTH + pooled - 1;
    count_pooled_released = 0;
    count_pooled_released_late = 0;
    count_candidate_bypass = 0;
    pop_enable[12] = 1'b0;
    release_rate = 100;
    send_updates(12, RESERVED_DEPTH + pooled);
    settle();
    run_watching(6);
    expect_count("pool entries", 12, int'(dut.pool_count[12]), pooled);
  endtask

  task automatic test_last_refilled_held();
    start_test("last_refilled_held");
    park_in_pool(1);

    // Hold the refilled entry as the candidate after the pool empties
    release_enable[12] = 1'b0;
    forced_pop = 12;
    run_watching(8);
    if ((dut.pool_count[12] != '0) || dut.spill_valid[12] || !queue_bus.unreleased[12]) begin
      fail("venue 12 refilled entry not waiting with an empty overflow path");
    end
    if (queue_bus.backlogged[12] !== 1'b1) begin
      fail("venue 12 not backlogged with a refilled candidate");
    end

    // Store a direct entry behind it
    forced_pop = 12;
    run_watching(2);
    send_updates(12, 1);
    settle();
    run_watching(3);
    expect_count("stored", 12, count_stored[12], RESERVED_DEPTH + 2);
    if (queue_bus.backlogged[12] !== 1'b1) begin
      fail("venue 12 lost backlogged when a direct entry arrived");
    end

    // Release the refilled entry, then hold the direct one
    release_enable[12] = 1'b1;
    run_watching(1);
    release_enable[12] = 1'b0;
    run_watching(2);
    if (!queue_bus.unreleased[12] || (queue_bus.backlogged[12] !== 1'b0)) begin
      fail("venue 12 still backlogged with a direct candidate and an empty overflow path");
    end
    release_enable[12] = 1'b1;
    run_watching(4);
    expect_count("refilled releases", 12, count_pooled_released, 1);
    expect_count("refilled releases after the pool emptied", 12, count_pooled_released_late, 1);
    end_test("last_refilled_held");
  endtask

  task automatic test_last_refilled_back_to_back();
    start_test("last_refilled_back_to_back");
    park_in_pool(2);

    // Land both pool entries on consecutive cycles, releasing as they land
    forced_pop = 12;
    step_watching();
    forced_pop = 12;
    run_watching(10);
    $display("  candidate loaded from a landing refill %0d times", count_candidate_bypass);
    if (count_candidate_bypass == 0) begin
      fail("no refill landed beside the release of the candidate ahead of it");
    end
    expect_count("refilled releases", 12, count_pooled_released, 2);
    if (count_pooled_released_late == 0) begin
      fail("no refilled entry was released after the pool emptied");
    end

    // Later entries go direct and keep their stamps
    pop_enable[12] = 1'b1;
    pop_rate = 100;
    send_updates(12, 3);
    repeat (20) step_watching();
    end_test("last_refilled_back_to_back");
  endtask

  task automatic test_full_pool();
    start_test("full_pool");
    for (int v = 1; v < NUM_VENUES; v++) begin
      offer_rate[v] = 5;
      send_updates(v, 40);
    end
    pop_enable[0] = 1'b0;
    pop_rate = 100;
    fill_pool();
    settle();
    for (int v = 1; v < NUM_VENUES; v++) begin
      expect_count("dropped", v, count_dropped[v], 0);
    end
    // A second venue overflowing meets the full pool
    run(50);
    offer_rate[2] = 100;
    pop_enable[2] = 1'b0;
    send_updates(2, RESERVED_DEPTH + 4);
    settle();
    expect_count("dropped", 2, count_dropped[2], 3);
    end_test("full_pool");
  endtask

  task automatic test_collision_full_pool();
    start_test("collision_full_pool");
    fill_pool();
    // Keep venue 0 flooding so every freed entry meets a waiting spill
    send_updates(0, 3000);
    pop_enable[0] = 1'b1;
    pop_rate = 100;
    run(1500);
    if (count_free_bypass < 100) begin
      fail($sformatf("free-list bypass taken %0d times", count_free_bypass));
    end
    end_test("collision_full_pool");
  endtask

  task automatic test_flood_beside_conforming();
    start_test("flood_beside_conforming");
    config_bus.active.pool_limit[0] = 10'd64;
    send_updates(0, 4000);
    for (int v = 1; v < NUM_VENUES; v++) begin
      offer_rate[v] = 3;
      send_updates(v, 400);
    end
    release_rate = 100;
    pop_rate = 100;
    run(3000);
    for (int v = 1; v < NUM_VENUES; v++) begin
      expect_count("dropped", v, count_dropped[v], 0);
    end
    if (count_dropped[0] == 0) begin
      fail("flooding venue never dropped");
    end
    end_test("flood_beside_conforming");
  endtask

  // Tell whether a venue that may release holds back an entry accepted
  // RELEASE_DELAY or more cycles earlier
  function automatic bit release_idle(int venue);
    int index;
    index = released_unpopped[venue];
    if (!release_enable[venue] || queue_bus.release_take[venue]) begin
      return 1'b0;
    end
    if (index >= model_accepted[venue].size()) begin
      return 1'b0;
    end
    return model_accepted[venue][index] <= cycle - RELEASE_DELAY;
  endfunction

  // A venue draining its pool while it keeps sending must not hold back old entries
  task automatic test_pool_drain_gaps();
    localparam int VENUE = 5;
    localparam int POOLED = 16;
    localparam int TOKENS_IN_FLIGHT = 6;
    localparam int STEPS = 40;
    int idle;
    start_test("pool_drain_gaps");
    config_bus.active.pool_limit[VENUE] = POOL_LIMIT_W'(2 * POOLED);
    pop_enable[VENUE] = 1'b0;
    release_rate = 100;
    release_enable[VENUE] = 1'b0;
    send_updates(VENUE, RESERVED_DEPTH + POOLED);
    settle();
    repeat (TOKENS_IN_FLIGHT + 4) begin
      release_enable[VENUE] = released_unpopped[VENUE] < TOKENS_IN_FLIGHT;
      step();
    end
    expect_count("pool entries", VENUE, int'(dut.pool_count[VENUE]), POOLED);

    // Pop one entry a cycle while the venue skips one arrival in eleven, with
    // a sequencer that holds a few released tokens
    pop_enable[VENUE] = 1'b1;
    pop_rate = 100;
    idle = 0;
    for (int k = 0; k < 11 * STEPS; k++) begin
      offer_rate[VENUE] = (k % 11 == 10) ? 0 : 100;
      if (send_queue[VENUE].size() == 0) begin
        send_updates(VENUE, 1);
      end
      release_enable[VENUE] = released_unpopped[VENUE] < TOKENS_IN_FLIGHT;
      step();
      if (release_idle(VENUE)) begin
        idle++;
        fail($sformatf("venue %0d released nothing while entry %0d, accepted in cycle %0d, waited",
                       VENUE, count_popped[VENUE] + released_unpopped[VENUE],
                       model_accepted[VENUE][released_unpopped[VENUE]]));
      end
    end
    $display("  %0d cycles without a release while an entry accepted %0d or more cycles earlier waited",
             idle, RELEASE_DELAY);
    expect_count("dropped", VENUE, count_dropped[VENUE], 0);
    send_queue[VENUE].delete();
    offer_rate[VENUE] = 100;
    release_enable[VENUE] = 1'b1;
    end_test("pool_drain_gaps");
  endtask

  // A venue living in the pool must still be popped once per cycle
  task automatic test_pool_refill_rate();
    localparam int WINDOW = 400;
    int popped_before;
    start_test("pool_refill_rate");
    config_bus.active.pool_limit[0] = 10'd256;
    send_updates(0, 1500);
    run(200);
    if (dut.pool_count[0] < 100) begin
      fail($sformatf("venue 0 holds only %0d pool entries before the window", dut.pool_count[0]));
    end
    release_rate = 100;
    pop_rate = 100;
    run(20);
    popped_before = count_popped[0];
    run(WINDOW);
    $display("  venue 0 popped %0d times in %0d cycles from the pool", count_popped[0] - popped_before,
             WINDOW);
    $display("  refill granted on the room of a pop %0d times", count_pop_room);
    if (count_pop_room == 0) begin
      fail("no refill was granted on the room of a pop");
    end
    if (count_popped[0] - popped_before < WINDOW - 2) begin
      fail($sformatf("venue 0 popped %0d times in %0d cycles, expected one a cycle",
                     count_popped[0] - popped_before, WINDOW));
    end
    if (dut.pool_count[0] == 0) begin
      fail("venue 0 left the pool before the window ended");
    end
    end_test("pool_refill_rate");
  endtask

  task automatic test_spill_contention();
    start_test("spill_contention");
    for (int v = 0; v < NUM_VENUES; v++) begin
      send_updates(v, RESERVED_DEPTH + 20);
    end
    release_rate = 100;
    pop_rate = 0;
    run(60);
    pop_rate = 100;
    run(200);
    for (int v = 0; v < NUM_VENUES; v++) begin
      send_updates(v, 20);
    end
    if (count_spill_wait == 0) begin
      fail("no spill register ever waited for a grant");
    end
    end_test("spill_contention");
  endtask

  task automatic test_resync();
    start_test("resync");
    release_rate = 100;
    pop_rate = 100;
    send(7, make_update(7, 1000, 1, 10, 20, 1, 1));
    send(7, make_update(7, 1001, 1, 10, 20, 1, 1));
    // A restarted venue is locked out until RESYNC
    send(7, make_update(7, 1, 1, 10, 20, 1, 1));
    send(7, make_update(7, 2, 1, 10, 20, 1, 1));
    send(7, make_heartbeat(7));
    settle();
    expect_count("rejected", 7, count_rejected[7], 2);
    resync_request[7] = 1'b1;
    step();
    send(7, make_heartbeat(7));
    send(7, make_update(7, 1, 1, 10, 20, 1, 1));
    send(7, make_update(7, 2, 1, 10, 20, 1, 1));
    send(7, make_update(7, 5, 1, 10, 20, 1, 1));
    send(7, make_update(7, 3, 1, 10, 20, 1, 1));
    settle();
    expect_count("stored", 7, count_stored[7], 5);
    expect_count("rejected", 7, count_rejected[7], 3);
    expect_count("gap-marked", 7, count_gap_marked[7], 1);
    // A request with a record already being validated waits for the next one
    send(7, make_update(7, 100, 1, 10, 20, 1, 1));
    step();
    resync_request[7] = 1'b1;
    send(7, make_update(7, 50, 1, 10, 20, 1, 1));
    send(7, make_update(7, 51, 1, 10, 20, 1, 1));
    settle();
    // Requests one and two cycles after a take-up stay waiting
    for (int delay = 0; delay < 3; delay++) begin
      resync_request[7] = 1'b1;
      step();
      send(7, make_update(7, 10 + delay, 1, 10, 20, 1, 1));
      run(1 + delay);
      resync_request[7] = 1'b1;
      settle();
      send(7, make_update(7, 5, 1, 10, 20, 1, 1));
      settle();
    end
    end_test("resync");
  endtask

  // Random traffic with every kind of record
  task automatic random_record(int venue);
    int pick;
    pick = $urandom % 100;
    if (pick < 5) begin
      send(venue, make_heartbeat(venue));
    end else if (pick < 8) begin
      send(venue, make_update(venue, next_sequence[venue] - 1 - 64'($urandom % 3), 1, 10, 20, 1, 1
           ));
    end else if (pick < 11) begin
      next_sequence[venue] += 64'(1 + ($urandom % 4));
      send_updates(venue, 1);
    end else if (pick < 13) begin
      send(venue, make_update(venue, next_sequence[venue], NUM_SYMBOLS + $urandom % 9, 1, 2, 1, 1));
      next_sequence[venue]++;
    end else if (pick < 15) begin
      send(venue, make_update(venue, next_sequence[venue], 2, 50, 40, 1, 1));
      next_sequence[venue]++;
    end else if (pick < 17) begin
      record_t record;
      record = make_update(venue, next_sequence[venue], $urandom % NUM_SYMBOLS, 0, 0, 0, 0);
      record.clear = 1'b1;
      send(venue, record);
      next_sequence[venue]++;
    end else if (pick < 18) begin
      next_sequence[venue] += 64'($urandom);
      send_updates(venue, 1);
    end else if ($urandom % 20000 == 0) begin
      // A restarted venue is rejected until the next RESYNC
      next_sequence[venue] = next_sequence[venue] / 2;
      send_updates(venue, 1);
    end else begin
      send_updates(venue, 1);
    end
  endtask

  task automatic test_random(int segments, int segment_cycles);
    start_test("random");
    for (int segment = 0; segment < segments; segment++) begin
      // Odd segments add a flooding venue to light traffic
      for (int v = 0; v < NUM_VENUES; v++) begin
        offer_rate[v] = int'($urandom % 6);
      end
      if (segment % 2 == 1) begin
        offer_rate[$urandom%NUM_VENUES] = 100;
      end
      for (int v = 0; v < NUM_VENUES; v++) begin
        config_bus.active.pool_limit[v] = POOL_LIMIT_W'($urandom % 200);
        for (int i = 0; i < segment_cycles * offer_rate[v] / 100 + 2; i++) begin
          random_record(v);
        end
      end
      release_rate = 20 + $urandom % 81;
      pop_rate = 30 + $urandom % 71;
      time_step_max = $urandom % 3;
      for (int c = 0; c < segment_cycles; c++) begin
        if ($urandom % 100 == 0) begin
          resync_request[$urandom%NUM_VENUES] = 1'b1;
        end
        step();
      end
      $display("  segment %0d: stored %0d dropped %0d rejected %0d", segment, count_stored.sum(),
               count_dropped.sum(), count_rejected.sum());
      for (int v = 0; v < NUM_VENUES; v++) begin
        send_queue[v].delete();
      end
    end
    end_test("random");
  endtask

  initial begin
    int seed;
    int random_segments;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("segments=%d", random_segments)) begin
      random_segments = 8;
    end
    rst_n = 1'b0;
    time_ns = '0;
    venue_tvalid = '0;
    venue_tdata = '0;
    cycle = 0;
    tests_passed = 0;
    tests_failed = 0;
    config_bus.active = '0;
    config_bus.epoch = '0;
    config_bus.halt = '0;
    config_bus.commit = 1'b0;
    config_bus.resync = '0;
    state_bus.init_done = 1'b0;
    state_bus.sweep_active = 1'b0;
    state_bus.stale = '0;
    queue_bus.release_take = '0;
    queue_bus.pop_valid = 1'b0;
    queue_bus.pop_venue = '0;
    flush_model();

    test_first_cycle_after_reset();
    test_reset_mid_traffic();
    test_sequence_numbers();
    test_sequence_halves();
    test_cross_and_range();
    test_equal_stamps();
    test_pool_limit();
    test_drop_gap_marker();
    test_spill_waits_newer_arrives();
    test_one_entry_list();
    test_last_refill_meets_arrival();
    test_last_refilled_held();
    test_last_refilled_back_to_back();
    test_full_pool();
    test_collision_full_pool();
    test_flood_beside_conforming();
    test_spill_contention();
    test_pool_refill_rate();
    test_pool_drain_gaps();
    test_resync();
    test_random(random_segments, 2500);

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $error("ingress unit tests failed");
    end
    $finish;
  end

endmodule
