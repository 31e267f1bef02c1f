// Cycle driver, reset, time, watchdog and test bookkeeping

class gz_env;
  virtual gz_tb_if vif;
  gz_venue_bfm venue;
  gz_egress_bfm egress;
  gz_axil_bfm axil;
  gz_trace_writer trace;
  gz_comparator comparator;
  gz_perf_monitor perf;
  gz_stim_reader stim;

  typedef struct {
    int cycle;
    int venue;
    longint unsigned stamp;
    record_t record;
  } accept_t;

  string test_name = "unnamed";
  bit stim_mode;

  // Cycle bookkeeping
  longint absolute_cycle = -1;
  int segment;
  int cycle = -1;
  bit initialized;
  int reset_left;
  int reset_request;
  bit released;
  int init_wait;
  int init_limit = NUM_SYMBOLS + 2000;
  int init_cycles = -1;
  bit ready_warned;

  // Time input
  longint unsigned time_now = 1000;
  longint unsigned segment_base = 1000;
  longint unsigned time_step = 2;
  longint unsigned jump_total;

  // Stimulus progress
  bit ended;
  int watchdog_cycles = 300000;
  bit expect_watchdog;
  int latency_limit = -1;
  int settle_limit = 140000;

  // Egress and venue records for directed tests
  int valid_since = -1;
  longint beat_count;
  longint last_beat_absolute = -1;
  bit keep_records = 1'b1;
  beat_t beats[$];
  int beat_cycles[$];
  accept_t accepts[$];

  function new(virtual gz_tb_if vif);
    this.vif = vif;
    venue = new(vif);
    egress = new(vif);
    axil = new(vif);
    trace = new();
    comparator = new();
    perf = new();
    stim = new();
  endfunction

  // Clocking loop: sample at the rising edge, drive at the falling edge
  task run();
    reset_left = 4;
    forever begin
      @(posedge vif.clk);
      sample();
      @(negedge vif.clk);
      advance();
      drive();
    end
  endtask

  // Return a quarter period after the next rising edge
  task step(int cycles = 1);
    repeat (cycles) @(posedge vif.clk);
    #0.5ns;
  endtask

  function void sample();
    gz_axil_op finished[$];
    if (!vif.rst_n) begin
      valid_since = -1;
      return;
    end

    // Venue handshakes
    for (int index = 0; index < NUM_VENUES; index++) begin
      if (vif.venue_tvalid[index] && vif.venue_tready[index]) begin
        record_t record = venue.take(index);
        if (!initialized) tb_error($sformatf("venue %0d beat accepted before initialization finished", index));
        trace.accept(cycle, index, vif.time_ns, record);
        perf.accept(cycle, index, vif.time_ns, record);
        if (keep_records) begin
          accept_t item;
          item.cycle = cycle;
          item.venue = index;
          item.stamp = vif.time_ns;
          item.record = record;
          accepts.push_back(item);
        end
      end
    end
    if (initialized && vif.venue_tready != '1 && !ready_warned) begin
      tb_error($sformatf("venue_tready fell to %04h at cycle %0d after initialization", vif.venue_tready, cycle));
      ready_warned = 1'b1;
    end

    // Egress handshake
    if (vif.egress_tvalid) begin
      if (valid_since < 0) valid_since = cycle;
      if (vif.egress_tready) begin
        beat_t beat = vif.egress_tdata;
        if (!initialized) tb_error("egress beat before initialization finished");
        trace.egress(cycle, beat);
        comparator.check(cycle, beat);
        perf.egress(valid_since, cycle, beat);
        beat_count++;
        last_beat_absolute = absolute_cycle;
        if (keep_records) begin
          beats.push_back(beat);
          beat_cycles.push_back(cycle);
        end
        valid_since = -1;
      end
    end

    // Quote table op and refill taps
    if (initialized) perf.observe(cycle, vif);

    // Control port
    axil.now = absolute_cycle;
    axil.sample(finished);
    foreach (finished[index]) finish_access(finished[index]);
  endfunction

  function void finish_access(gz_axil_op op);
    int address_cycle = cycle - int'(op.done_absolute - op.address_absolute);
    if (op.is_write) trace.write_done(cycle, op.address, op.data, op.resp);
    else trace.read_done(cycle, op.address, op.read_data, op.resp, address_cycle);
    if (op.resp != op.expected_resp) begin
      tb_error($sformatf("%s answered %s, expected %s", op.describe(), resp_name(op.resp),
                         resp_name(op.expected_resp)));
    end
    if (!op.is_write && op.check_data && ((op.read_data ^ op.expected_data) & op.mask) != 0) begin
      tb_error($sformatf("%s returned %08h, expected %08h under mask %08h", op.describe(), op.read_data,
                         op.expected_data, op.mask));
    end
  endfunction

  function void begin_reset();
    int venue_dropped;
    int access_dropped;
    segment++;
    venue_dropped = venue.flush(segment);
    access_dropped = axil.flush(segment);
    valid_since = -1;
    perf.restart();
    tb_info($sformatf("reset at cycle %0d, %0d venue beats and %0d accesses cut off", absolute_cycle,
                      venue_dropped, access_dropped));
  endfunction

  function void advance();
    absolute_cycle++;

    // Reset
    if (stim_mode && initialized && segment < stim.segments - 1 && cycle + 1 == stim.reset_cycle[segment])
      reset_request = stim.reset_length[segment];
    if (reset_request > 0) begin
      reset_left = reset_request;
      reset_request = 0;
      begin_reset();
    end
    if (reset_left > 0) begin
      vif.rst_n = 1'b0;
      reset_left--;
      initialized = 1'b0;
      cycle = -1;
      released = 1'b0;
      init_wait = 0;
    end else begin
      released = !vif.rst_n;
      vif.rst_n = 1'b1;
      if (initialized) begin
        cycle++;
      end else begin
        init_wait++;
        // The cycle in which rst_n rises is skipped, since venue_tready may depend on rst_n through logic
        if (!released && vif.venue_tready == '1) begin
          initialized = 1'b1;
          cycle = 0;
          ready_warned = 1'b0;
          segment_base = time_now;
          jump_total = 0;
          if (init_cycles < 0) init_cycles = init_wait;
          trace.init(absolute_cycle);
          tb_info($sformatf("initialization finished at cycle %0d after %0d cycles", absolute_cycle, init_wait));
        end else if (init_wait > init_limit) begin
          tb_error($sformatf("initialization not finished %0d cycles after reset", init_limit));
          finish_test();
        end
      end
    end

    // Stimulus events of this cycle
    if (initialized) begin
      if (stim_mode) apply_events();
      time_now = segment_base + time_step * longint'(cycle) + jump_total;
    end

    if (absolute_cycle % 50000 == 0 && absolute_cycle > 0)
      tb_info($sformatf("cycle %0d, %0d beats out, %0d venue beats waiting", absolute_cycle, beat_count, venue.queued()));

    // Watchdog
    if (stim_mode ? (initialized && segment == stim.segments - 1 && cycle > stim.end_cycle + 100000 + settle_limit)
                  : absolute_cycle > watchdog_cycles)
      watchdog_fired();
  endfunction

  function void apply_events();
    while (stim.ready_events[segment].size() > 0 && stim.ready_events[segment][0].cycle <= cycle) begin
      gz_stim_reader::ready_event_t item = stim.ready_events[segment].pop_front();
      if (item.random_mode) egress.set_random(item.percent, item.seed);
      else egress.set_fixed(item.level);
    end
    while (stim.jump_events[segment].size() > 0 && stim.jump_events[segment][0].cycle <= cycle) begin
      gz_stim_reader::jump_event_t item = stim.jump_events[segment].pop_front();
      jump_total += item.delta;
    end
    if (segment == stim.segments - 1 && cycle == stim.end_cycle) ended = 1'b1;
  endfunction

  function void drive();
    vif.time_ns = time_now;
    venue.drive(segment, cycle, initialized);
    egress.drive();
    axil.now = absolute_cycle;
    axil.drive(segment, cycle, initialized, !vif.rst_n);
  endfunction

  function void watchdog_fired();
    if (expect_watchdog) begin
      tb_info($sformatf("watchdog fired at cycle %0d, as this test expects", absolute_cycle));
    end else begin
      tb_error($sformatf("watchdog fired at cycle %0d (segment cycle %0d)", absolute_cycle, cycle));
    end
    finish_test();
  endfunction

  function void finish_test();
    comparator.finish();
    if (latency_limit >= 0) begin
      if (perf.matched == 0) tb_error("latency limit given but no live beat was matched to its arrival");
      else if (perf.latency_max > latency_limit)
        tb_error($sformatf("latency %0d cycles is above the limit of %0d", perf.latency_max, latency_limit));
    end
    if (!stim_mode && expect_watchdog && absolute_cycle <= watchdog_cycles)
      tb_error("the watchdog did not fire");
    perf.finish();
    $display("FIGURES cycles=%0d init_cycles=%0d %s", absolute_cycle + 1, init_cycles, perf.figures());
    trace.close();
    if (error_count == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, error_count);
      $fatal(1, "test failed");
    end
  endfunction

  // Stimulus file test
  task run_stim();
    while (!ended) step();
    while (!axil.idle()) step();
    egress.set_fixed(1'b1);
    wait_quiet(200);
    wait_settled();
    wait_quiet(200);
    foreach (stim.reg_checks[index]) begin
      gz_axil_op op = new();
      op.is_write = 1'b0;
      op.segment = segment;
      op.cycle = -1;
      op.address = stim.reg_checks[index].address;
      op.check_data = 1'b1;
      op.expected_data = stim.reg_checks[index].expected;
      op.mask = stim.reg_checks[index].mask;
      axil.push(op);
      wait_access(op);
    end
    finish_test();
  endtask

  // Wait until no beat has left for a number of cycles
  task wait_quiet(int cycles);
    int quiet = 0;
    while (quiet < cycles) begin
      longint count_before = beat_count;
      step();
      if (beat_count != count_before || vif.egress_tvalid) quiet = 0;
      else quiet++;
    end
  endtask

  // Poll STATUS until the last commit has drained and the sweep has ended.
  // The limit allows two full sweeps at one slot in eight, because a venue
  // that turns stale during the wait starts the sweep again.
  task wait_settled();
    longint started = absolute_cycle;
    bit [31:0] status;
    forever begin
      read(REG_STATUS, status);
      if (!status[STATUS_COMMIT_PENDING] && !status[STATUS_SWEEP_ACTIVE]) begin
        tb_info($sformatf("STATUS showed no commit pending and no sweep after %0d cycles", absolute_cycle - started));
        return;
      end
      if (absolute_cycle - started > settle_limit) begin
        tb_error($sformatf("STATUS is %0h after %0d cycles, COMMIT_PENDING or SWEEP_ACTIVE never cleared", status,
                           settle_limit));
        return;
      end
      step(100);
    end
  endtask

  // Directed test helpers
  task wait_access(gz_axil_op op);
    while (!op.done) step();
  endtask

  function gz_axil_op queue_write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF,
                                  bit [1:0] expected_resp = RESP_OKAY);
    gz_axil_op op = new();
    op.is_write = 1'b1;
    op.segment = segment;
    op.cycle = -1;
    op.address = address;
    op.data = data;
    op.strobe = strobe;
    op.expected_resp = expected_resp;
    axil.push(op);
    return op;
  endfunction

  function gz_axil_op queue_read(bit [11:0] address, bit check_data = 1'b0, bit [31:0] expected = '0,
                                 bit [31:0] mask = 32'hFFFF_FFFF, bit [1:0] expected_resp = RESP_OKAY);
    gz_axil_op op = new();
    op.is_write = 1'b0;
    op.segment = segment;
    op.cycle = -1;
    op.address = address;
    op.check_data = check_data;
    op.expected_data = expected;
    op.mask = mask;
    op.expected_resp = expected_resp;
    axil.push(op);
    return op;
  endfunction

  task write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF, bit [1:0] expected_resp = RESP_OKAY);
    gz_axil_op op = queue_write(address, data, strobe, expected_resp);
    wait_access(op);
  endtask

  task read(bit [11:0] address, output bit [31:0] data, input bit [1:0] expected_resp = RESP_OKAY);
    gz_axil_op op = queue_read(address, 1'b0, '0, '0, expected_resp);
    wait_access(op);
    data = op.read_data;
  endtask

  task check_read(bit [11:0] address, bit [31:0] expected, bit [31:0] mask = 32'hFFFF_FFFF,
                  bit [1:0] expected_resp = RESP_OKAY);
    gz_axil_op op = queue_read(address, 1'b1, expected, mask, expected_resp);
    wait_access(op);
  endtask

  // Hold reset, returning in its last cycle so that the caller can act in the first cycle after it
  task reset(int cycles);
    reset_request = cycles;
    step();
    while (reset_left > 0 || vif.rst_n) step();
  endtask

  task wait_init();
    while (!initialized) step();
  endtask

  function void send(int venue_index, record_t record);
    venue.push(venue_index, segment, -1, record);
  endfunction

  task wait_beats(int count, int limit);
    int waited = 0;
    while (beats.size() < count && waited < limit) begin
      step();
      waited++;
    end
    if (beats.size() < count)
      tb_error($sformatf("%0d egress beats seen, %0d expected within %0d cycles", beats.size(), count, limit));
  endtask
endclass
