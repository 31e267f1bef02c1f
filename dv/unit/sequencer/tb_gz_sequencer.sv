// Sequencer unit testbench

module tb_gz_sequencer;
  import gz_pkg::*;

  // Venue numbers are passed as int and only index 16-entry arrays
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int VENUES = gz_pkg::NUM_VENUES;
  localparam int DEPTH = gz_pkg::RESERVED_DEPTH;
  localparam int CREDITS = gz_pkg::EGRESS_DEPTH + 1;
  localparam int LEVELS = $clog2(VENUES);
  localparam longint ISOLATION_BASE = 64'(LEVELS + 2);
  localparam longint ISOLATION_STEP = 64'(2 * LEVELS + 1);
  localparam int POOL_LIMIT = 32;
  localparam int REFILL_DELAY = 2;
  localparam int POOL_LANDING = 6;
  localparam int RETURN_DELAY = 12;
  localparam int GRANT_LATENCY = RELEASE_DELAY + 1 + LEVELS;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  // Traffic kinds
  typedef enum int {
    TRAFFIC_OFF,
    TRAFFIC_RANDOM,
    TRAFFIC_FLOOD,
    TRAFFIC_SCRIPT,
    TRAFFIC_PLAN
  } traffic_e;

  typedef struct {
    entry_t entry;
    longint accepted;
    longint ready;
    bit in_pool;
    bit covered;
  } stored_t;

  typedef struct {
    longint due;
    op_kind_e kind;
    symbol_t symbol;
    venue_t venue;
    entry_t entry;
    longint accepted;
  } expected_t;

  // A credit token as the specification sees it
  typedef struct {
    int venue;
    longint key;
    bit late;
    bit conforming;
    longint others;
    logic [VENUES-1:0] lapsed;
  } credit_token_t;

  logic clk;
  logic rst_n;
  logic [TIME_W-1:0] time_ns;
  longint cycle;

  gz_config_if config_bus ();
  gz_queue_if queue_bus ();
  gz_walk_if walk_bus ();
  gz_credit_if credit_bus ();
  gz_op_if op_bus ();

  gz_sequencer dut (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .config_bus(config_bus.user),
      .queue(queue_bus.sequencer),
      .walk(walk_bus.issue),
      .credit(credit_bus.sequencer),
      .op_out(op_bus.source)
  );

  // Internal balances and spare counts, compared with the reference
  int peek_balance[VENUES];
  int peek_spare[VENUES];

  for (genvar g = 0; g < VENUES; g++) begin : g_peek
    assign peek_balance[g] = int'(dut.g_venue[g].u_credit.balance);
    assign peek_spare[g] = int'(dut.g_venue[g].u_leaf.spare_held);
  end

  // Lone-head pass at the root of the credit tree, as its node checker flags it
  logic root_lone_pass;

  assign root_lone_pass = dut.u_credit_tree.g_node[1].u_node.u_node_chk.lone_pass;

  // Work conservation checker, fed with the entries this model stores
  // A test whose ingress model lands pool entries by hand turns the rule off.
  logic [VENUES-1:0] stored_now;
  bit work_judged;

  gz_work_chk #(
      .NUM_VENUES(VENUES),
      .TREE_LEVELS(LEVELS),
      .STORE_DELAY(0)
  ) u_work_chk (
      .clk(clk),
      .rst_n(rst_n),
      .enable(work_judged),
      .time_ns(time_ns),
      .stored(stored_now),
      .live_slot(dut.slot && !walk_bus.sweep_take),
      .grant(queue_bus.pop_valid),
      .grant_venue(queue_bus.pop_venue)
  );

  always @(posedge clk) begin
    stored_now <= '0;
  end

  // Ingress model state
  stored_t stored[VENUES][$];
  int released[VENUES];
  int next_id[VENUES];
  int issued_id[VENUES];
  int dropped[VENUES];
  bit head_pending;
  stored_t head_next;
  venue_t head_venue_next;
  bit auto_refill;
  bit conforming_spare_free;

  // Traffic
  traffic_e traffic[VENUES];
  int rate[VENUES];
  int bucket[VENUES];
  int script_period[VENUES];
  int script_phase[VENUES];
  longint plan[VENUES][$];
  longint pool_plan[VENUES][$];
  bit traffic_on;

  // Walker and egress model
  bit init_active;
  int init_left;
  symbol_t init_symbol;
  bit sweep_active;
  int sweep_left;
  symbol_t sweep_symbol;
  longint return_due[$];
  logic [1:0] returned_next;
  bit egress_hold;
  int hold_percent;

  // Reference state
  int ref_balance[VENUES];
  int ref_outstanding;
  int ref_phase;
  bit ref_conforming[VENUES];
  expected_t expected[$];
  longint release_cycle[VENUES][$];
  longint other_grants;
  longint snapshot[VENUES][$];
  longint last_stamp;
  int last_venue;
  bit order_started;

  // Specification view: conformance, tokens and covered entries
  bit spec_conform[VENUES];
  bit spec_late[VENUES];
  bit late_after_view[VENUES];
  longint last_lapse[VENUES];
  credit_token_t credit_view[VENUES][$];
  int spare_view[VENUES];
  bit covered_issued;
  longint covered_stamp;
  int covered_venue;
  longint spec_worst_isolation;
  int spec_worst_lapsed;
  int switch_waiting;
  int spare_pop_covered;
  int late_release_seen;
  int spare_hold_seen;
  int root_pass_seen;
  int spare_releases;

  // Measurements
  longint worst_latency[VENUES];
  longint worst_isolation;
  longint slots_seen;
  longint live_grants[VENUES];
  longint sweep_ops;
  longint live_slots_idle;
  longint live_slots_overdue;
  longint test_overdue;
  longint test_idle_age;
  longint grant_wait_min[VENUES];
  longint grant_wait_max[VENUES];
  int min_balance[VENUES];

  string unit_test;
  int errors;
  int test_errors;
  int passed;
  int failed;

  // Clock and time
  initial begin
    cycle = 0;
    time_ns = 64'd1000;
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    time_ns <= time_ns + 1;
  end

  // Deterministic random sources, reseeded by each test. Arrival decisions
  // draw from their own source, so a flood does not change the other venues'
  // arrivals.
  int unsigned rng_state;
  int unsigned traffic_state;

  function automatic int unsigned step(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned rand32();
    return step(rng_state);
  endfunction

  function automatic int unsigned traffic_below(int unsigned limit);
    return step(traffic_state) % limit;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic void fail(string message);
    errors++;
    test_errors++;
    if (test_errors <= 10) begin
      $display("  ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int cap_of(int v);
    int credit_max;
    credit_max = int'(config_bus.active.credit_max[v]);
    if (credit_max > DEPTH) begin
      credit_max = DEPTH;
    end
    return credit_max * SHARE_UNIT;
  endfunction

  function automatic int pool_count(int v);
    int count;
    count = 0;
    for (int i = 0; i < stored[v].size(); i++) begin
      if (stored[v][i].in_pool && stored[v][i].ready > cycle) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit holds_pool_entry(int v);
    for (int i = 0; i < stored[v].size(); i++) begin
      if (stored[v][i].in_pool) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit spec_before(longint stamp, int venue, longint other_stamp,
                                     int other_venue);
    return stamp < other_stamp || (stamp == other_stamp && venue < other_venue);
  endfunction

  function automatic int lapsed_count(logic [VENUES-1:0] lapsed);
    int count;
    count = 0;
    for (int v = 0; v < VENUES; v++) begin
      count += int'(lapsed[v]);
    end
    return count;
  endfunction

  // Store one entry as the ingress would
  function automatic void accept(int v, longint stamp, longint ready, bit in_pool);
    stored_t item;
    item.entry = '0;
    item.entry.stamp = stamp_t'(stamp);
    item.entry.symbol = symbol_t'(rand32());
    item.entry.clear = (rand_below(8) == 0);
    item.entry.gap = (rand_below(16) == 0);
    item.entry.bid_price = price_t'(next_id[v]);
    item.entry.ask_price = price_t'(next_id[v] + 1000000);
    item.entry.bid_size = size_t'(rand32());
    item.entry.ask_size = size_t'(rand32());
    item.accepted = cycle;
    item.ready = ready;
    item.in_pool = in_pool;
    item.covered = 1'b0;
    next_id[v]++;
    stored[v].push_back(item);

    // Show the store to the work conservation checker, which takes one a cycle
    if (stored_now[v]) begin
      fail($sformatf("venue %0d stored two entries in one cycle", v));
    end
    stored_now[v] = 1'b1;
  endfunction

  function automatic void arrive(int v);
    if (pool_count(v) == 0 && stored[v].size() < DEPTH) begin
      accept(v, longint'(time_ns), cycle + longint'(RELEASE_DELAY), 1'b0);
    end else if (pool_count(v) < POOL_LIMIT) begin
      accept(v, longint'(time_ns), NEVER, 1'b1);
    end else begin
      dropped[v]++;
    end
  endfunction

  function automatic bit is_unreleased(int v, longint at_cycle);
    return released[v] < stored[v].size() && released[v] < DEPTH &&
        stored[v][released[v]].ready <= at_cycle;
  endfunction

  // Count the releasable entries, which land in order
  function automatic int releasable(int v, longint at_cycle);
    int count;
    count = 0;
    for (int i = released[v]; i < stored[v].size() && i < DEPTH; i++) begin
      if (stored[v][i].ready > at_cycle) begin
        break;
      end
      count++;
    end
    return count;
  endfunction

  // Follow a release in the specification view
  // An entry is covered when its venue conformed from its acceptance until
  // this release. A covered entry must not find a later one issued already.
  function automatic void spec_release(int v, bit paid, logic [VENUES-1:0] lapsed_now);
    credit_token_t token;
    longint stamp;
    int index;
    bit waiting;
    bit late_waiting;
    index = released[v];
    if (index >= stored[v].size()) begin
      return;
    end
    stamp = longint'(stored[v][index].entry.stamp);
    stored[v][index].covered = spec_conform[v] && last_lapse[v] < stored[v][index].accepted;
    if (stored[v][index].covered && covered_issued && spec_before(
            stamp, v, covered_stamp, covered_venue
        )) begin
      fail($sformatf(
           "venue %0d stamp %0d released after venue %0d stamp %0d was issued",
           v,
           stamp,
           covered_venue,
           covered_stamp
           ));
    end

    // Note a spare release while a conforming credit token of the venue waits
    if (!paid) begin
      waiting = 1'b0;
      for (int i = 0; i < credit_view[v].size(); i++) begin
        waiting |= credit_view[v][i].conforming;
      end
      switch_waiting += int'(waiting);
      spare_view[v]++;
      spare_releases++;
      return;
    end

    // Note a conforming release while another venue is no longer backlogged
    // but still has late credit tokens in the tree
    late_waiting = 1'b0;
    for (int x = 0; x < VENUES; x++) begin
      for (int i = 0; x != v && !spec_late[x] && i < credit_view[x].size(); i++) begin
        late_waiting |= credit_view[x][i].late;
      end
    end
    late_release_seen += int'(late_waiting && spec_conform[v]);

    token.venue = v;
    token.key = stamp;
    token.late = spec_late[v];
    token.conforming = spec_conform[v];
    token.others = 0;
    token.lapsed = lapsed_now;
    credit_view[v].push_back(token);
  endfunction

  // Follow a grant in the specification view
  // The grant stage takes the credit root whenever it holds a token, so the
  // root's valid flag tells which kind of token this grant spends.
  function automatic void spec_grant(int u);
    credit_token_t granted;
    bit credit;
    int bound;
    longint stamp;
    credit = dut.credit_root_valid;
    granted.venue = u;
    granted.key = 0;
    granted.late = 1'b0;
    granted.conforming = 1'b0;
    granted.others = 0;
    granted.lapsed = '0;
    if (credit) begin
      if (int'(dut.credit_root_token.venue) != u) begin
        fail($sformatf(
             "credit grant of venue %0d while the root holds venue %0d",
             u,
             dut.credit_root_token.venue
             ));
      end
      if (credit_view[u].size() == 0) begin
        fail($sformatf("credit grant of venue %0d, which holds no credit token", u));
      end else begin
        granted = credit_view[u].pop_front();
      end
    end else if (spare_view[u] == 0) begin
      fail($sformatf("spare grant of venue %0d, which holds no spare token", u));
    end else begin
      spare_view[u]--;
      if (stored[u].size() != 0 && stored[u][0].covered) begin
        spare_pop_covered++;
      end

      // Check the spare root hold
      for (int i = 0; i < credit_view[u].size(); i++) begin
        if (!credit_view[u][i].late) begin
          fail($sformatf("spare grant of venue %0d while its on-time credit token keyed %0d waits", u,
                         credit_view[u][i].key));
          break;
        end
      end
    end

    // Count the grant for every waiting token, unless it went to an older conforming token
    for (int w = 0; w < VENUES; w++) begin
      for (int i = 0; i < credit_view[w].size(); i++) begin
        if (!(granted.conforming && spec_before(
                granted.key, granted.venue, credit_view[w][i].key, w
            ))) begin
          credit_view[w][i].others++;
        end
      end
    end

    // Check the isolation bound of a conforming token
    if (credit && granted.conforming) begin
      bound = (LEVELS + 2) + (2 * LEVELS + 2) * lapsed_count(granted.lapsed);
      if (granted.others > spec_worst_isolation) begin
        spec_worst_isolation = granted.others;
        spec_worst_lapsed = lapsed_count(granted.lapsed);
      end
      if (granted.others > longint'(bound)) begin
        fail($sformatf(
             "venue %0d token keyed %0d waited for %0d other grants with N = %0d (bound %0d)",
             u,
             granted.key,
             granted.others,
             lapsed_count(
                 granted.lapsed
             ),
             bound
             ));
      end
    end

    // Check that no covered entry with an earlier stamp is still waiting
    if (stored[u].size() != 0 && stored[u][0].covered) begin
      stamp = longint'(stored[u][0].entry.stamp);
      for (int w = 0; w < VENUES; w++) begin
        for (int i = 0; w != u && i < released[w] && i < stored[w].size(); i++) begin
          if (stored[w][i].covered && spec_before(
                  longint'(stored[w][i].entry.stamp), w, stamp, u
              )) begin
            fail($sformatf(
                 "venue %0d stamp %0d issued before venue %0d stamp %0d",
                 u,
                 stamp,
                 w,
                 stored[w][i].entry.stamp
                 ));
          end
        end
      end
      if (!covered_issued || spec_before(covered_stamp, covered_venue, stamp, u)) begin
        covered_stamp = stamp;
        covered_venue = u;
      end
      covered_issued = 1'b1;
    end
  endfunction

  // Drive inputs for the next cycle
  always @(posedge clk) begin
    for (int v = 0; v < VENUES; v++) begin
      queue_bus.unreleased[v] <= is_unreleased(v, cycle + 1);
      queue_bus.release_count[v] <= gz_pkg::RELEASE_COUNT_W'(releasable(v, cycle + 1));
      queue_bus.release_stamp[v] <= is_unreleased(v, cycle + 1) ?
          stored[v][released[v]].entry.stamp : stamp_t'(rand32());
      queue_bus.backlogged[v] <= (pool_count(
          v
      ) != 0) || (is_unreleased(
          v, cycle + 1
      ) && stored[v][released[v]].in_pool);
    end
    queue_bus.head_valid <= head_pending;
    queue_bus.head_venue <= head_venue_next;
    queue_bus.head <= head_next.entry;
    walk_bus.init_active <= init_active;
    walk_bus.init_symbol <= init_symbol;
    walk_bus.sweep_active <= sweep_active;
    walk_bus.sweep_symbol <= sweep_symbol;
    credit_bus.returned <= returned_next;
  end

  // Sample the cycle, check it and advance the models
  always @(negedge clk) begin
    if (rst_n) begin
      check_cycle();
    end else begin
      head_pending <= 1'b0;
    end
  end

  task automatic check_cycle();
    logic [VENUES-1:0] take;
    bit pop;
    venue_t pop_venue;
    bit issue;
    bit slot;
    bit sweep_expected;
    int returned_now;
    int nonconforming;
    logic [VENUES-1:0] lapsed_now;

    head_pending <= 1'b0;
    take = queue_bus.release_take;
    pop = queue_bus.pop_valid;
    pop_venue = queue_bus.pop_venue;
    issue = credit_bus.issue;
    returned_now = int'(credit_bus.returned);

    // Check the op leaving this cycle
    if (expected.size() != 0 && expected[0].due == cycle) begin
      check_op(expected.pop_front());
    end else if (op_bus.valid) begin
      fail($sformatf("unexpected op kind %0d", op_bus.op.kind));
    end

    // Check slot use and egress credit
    slot = !init_active && ref_outstanding < CREDITS;
    sweep_expected = slot && sweep_active && ref_phase == SWEEP_PERIOD - 1;
    if (int'(dut.u_issue.outstanding) != ref_outstanding) begin
      fail($sformatf("outstanding %0d, expected %0d", dut.u_issue.outstanding, ref_outstanding));
    end
    if (walk_bus.sweep_take != sweep_expected) begin
      fail("sweep op not in its eighth slot");
    end
    if (pop && (!slot || sweep_expected)) begin
      fail("grant outside a live slot");
    end
    if (issue != (sweep_expected || pop)) begin
      fail("issue pulse does not match the slot");
    end
    if (walk_bus.init_take != init_active) begin
      fail("init take does not follow init");
    end
    if (init_active && (issue || pop)) begin
      fail("issue during init");
    end
    if (slot) begin
      ref_phase = (ref_phase + 1) % SWEEP_PERIOD;
      slots_seen++;
    end
    ref_outstanding += int'(issue) - returned_now;

    // Expect the ops decided this cycle
    if (init_active) begin
      expected.push_back('{cycle + 2, OP_INIT, init_symbol, '0, '0, 0});
      init_symbol++;
      init_left--;
      if (init_left == 0) begin
        init_active = 1'b0;
      end
    end
    if (sweep_expected) begin
      expected.push_back('{cycle + 2, OP_SWEEP, sweep_symbol, '0, '0, 0});
      sweep_symbol++;
      sweep_ops++;
      sweep_left--;
      if (sweep_left == 0) begin
        sweep_active = 1'b0;
      end
    end

    // Check the balances against the reference
    for (int v = 0; v < VENUES; v++) begin
      if (peek_balance[v] != ref_balance[v]) begin
        fail($sformatf("venue %0d balance %0d, expected %0d", v, peek_balance[v], ref_balance[v]));
      end
      if (conforming_spare_free && v != 0 && peek_spare[v] != 0) begin
        fail($sformatf("venue %0d holds a spare token", v));
      end
      if (ref_balance[v] < min_balance[v]) begin
        min_balance[v] = ref_balance[v];
      end
    end

    // Find the venues that are backlogged and those that conform in this cycle
    // A refilled entry counts until its issue, which is wider than the
    // specification's refilled entry waiting for release, so this view can
    // only find fewer venues conforming than the design does.
    for (int v = 0; v < VENUES; v++) begin
      bit late_waiting;
      late_waiting = 1'b0;
      for (int i = 0; i < credit_view[v].size(); i++) begin
        late_waiting |= credit_view[v][i].late;
      end
      spec_late[v] = holds_pool_entry(v) || spare_view[v] != 0 || late_after_view[v];
      late_after_view[v] = spec_late[v] && is_unreleased(v, cycle);
      spec_conform[v] = !spec_late[v] && !late_waiting && !(take[v] && ref_balance[v] < SHARE_UNIT);
      lapsed_now[v] = !spec_conform[v];
      if (!spec_conform[v]) begin
        last_lapse[v] = cycle;
      end
    end
    for (int v = 0; v < VENUES; v++) begin
      for (int i = 0; i < credit_view[v].size(); i++) begin
        credit_view[v][i].lapsed |= lapsed_now;
      end
    end

    // Releases
    for (int v = 0; v < VENUES; v++) begin
      bit paid;
      int cap;
      paid = 1'b0;
      cap  = cap_of(v) + SHARE_UNIT * releasable(v, cycle);
      if (take[v]) begin
        if (!is_unreleased(v, cycle)) begin
          fail($sformatf("venue %0d released without an entry", v));
        end
        paid = (ref_balance[v] >= SHARE_UNIT);
        if (!paid) begin
          ref_conforming[v] = 1'b0;
        end
        spec_release(v, paid, lapsed_now);
        released[v]++;
        release_cycle[v].push_back(cycle);
        snapshot[v].push_back(other_grants);
      end
      if (pool_count(v) != 0) begin
        ref_conforming[v] = 1'b0;
      end
      ref_balance[v] = ref_balance[v] - (paid ? SHARE_UNIT : 0) +
          (slot ? int'(config_bus.active.share[v]) : 0);
      if (ref_balance[v] > cap) begin
        ref_balance[v] = cap;
      end
    end

    // Grants
    nonconforming = 0;
    for (int v = 0; v < VENUES; v++) begin
      nonconforming += int'(!ref_conforming[v]);
    end
    if (pop) begin
      if (released[pop_venue] == 0) begin
        fail($sformatf("venue %0d popped without a released token", pop_venue));
      end else begin
        stored_t item;
        longint waited;
        spec_grant(int'(pop_venue));
        item = stored[pop_venue].pop_front();
        released[pop_venue]--;
        void'(release_cycle[pop_venue].pop_front());
        waited = other_grants - snapshot[pop_venue].pop_front();
        if (cycle - item.accepted < grant_wait_min[pop_venue]) begin
          grant_wait_min[pop_venue] = cycle - item.accepted;
        end
        if (cycle - item.accepted > grant_wait_max[pop_venue]) begin
          grant_wait_max[pop_venue] = cycle - item.accepted;
        end
        if (ref_conforming[pop_venue]) begin
          if (waited > worst_isolation) begin
            worst_isolation = waited;
          end
          if (waited > ISOLATION_BASE + ISOLATION_STEP * longint'(nonconforming)) begin
            fail($sformatf("venue %0d waited for %0d other grants", pop_venue, waited));
          end
        end else begin
          other_grants++;
        end
        live_grants[pop_venue]++;
        head_pending <= 1'b1;
        head_next <= item;
        head_venue_next <= pop_venue;
        expected.push_back('{cycle + 2, item.entry.clear ? OP_CLEAR : OP_UPDATE, item.entry.symbol,
                             pop_venue, item.entry, item.accepted});
      end
    end else if (slot && !sweep_expected) begin
      live_slots_idle++;
      for (int v = 0; v < VENUES; v++) begin
        if (stored[v].size() != 0 && cycle - stored[v][0].accepted > test_idle_age) begin
          test_idle_age = cycle - stored[v][0].accepted;
        end
      end
      for (int v = 0; v < VENUES; v++) begin
        if (stored[v].size() != 0 && cycle - stored[v][0].accepted >= GRANT_LATENCY) begin
          live_slots_overdue++;
          test_overdue++;
          if (work_judged) begin
            fail($sformatf("live slot idle while venue %0d stores an entry accepted in cycle %0d", v,
                           stored[v][0].accepted));
          end
          break;
        end
      end
    end

    // Note a spare root held back for an on-time credit token, and root lone-head passes
    if (slot && !sweep_expected && dut.spare_root_valid && !dut.spare_root_ready) begin
      spare_hold_seen++;
    end
    root_pass_seen += int'(root_lone_pass);

    // Land pool entries as reserved space opens
    for (int v = 0; v < VENUES; v++) begin
      if (auto_refill) begin
        for (int i = 0; i < DEPTH && i < stored[v].size(); i++) begin
          if (stored[v][i].in_pool && stored[v][i].ready == NEVER) begin
            stored[v][i].ready = cycle + longint'(REFILL_DELAY);
            break;
          end
        end
      end
    end

    // New arrivals
    for (int v = 0; v < VENUES; v++) begin
      if (slot) begin
        bucket[v] += int'(config_bus.active.share[v]);
        if (bucket[v] > cap_of(v)) begin
          bucket[v] = cap_of(v);
        end
      end
      if (traffic_on && !init_active) begin
        case (traffic[v])
          TRAFFIC_FLOOD: arrive(v);
          TRAFFIC_RANDOM: begin
            if (traffic_below(65536) < rate[v] && bucket[v] >= SHARE_UNIT) begin
              bucket[v] -= SHARE_UNIT;
              arrive(v);
            end
          end
          TRAFFIC_SCRIPT: begin
            script_phase[v] += 256;
            if (script_phase[v] >= script_period[v]) begin
              script_phase[v] -= script_period[v];
              arrive(v);
            end
          end
          TRAFFIC_PLAN: begin
            if (pool_plan[v].size() != 0 && pool_plan[v][0] <= cycle) begin
              void'(pool_plan[v].pop_front());
              accept(v, longint'(time_ns), cycle + longint'(POOL_LANDING), 1'b1);
            end else if (plan[v].size() != 0 && plan[v][0] <= cycle) begin
              void'(plan[v].pop_front());
              arrive(v);
            end
          end
          default: ;
        endcase
      end
    end

    // Return egress credit
    if (issue) begin
      return_due.push_back(cycle + longint'(RETURN_DELAY) + longint'(rand_below(4)));
    end
    if (hold_percent != 0) begin
      egress_hold = (rand_below(100) < hold_percent);
    end
    returned_next = 2'd0;
    if (!egress_hold) begin
      while (returned_next < 2'd2 && return_due.size() != 0 && return_due[0] <= cycle + 1) begin
        void'(return_due.pop_front());
        returned_next++;
      end
    end
  endtask

  task automatic check_op(expected_t item);
    op_t op;
    op = op_bus.op;
    if (!op_bus.valid) begin
      fail($sformatf("missing op of kind %0d", item.kind));
      return;
    end
    if (op.kind != item.kind || op.symbol != item.symbol) begin
      fail($sformatf("op kind %0d symbol %0d, expected kind %0d symbol %0d", op.kind, op.symbol,
                     item.kind, item.symbol));
    end
    if (op.settings.epoch != config_bus.epoch || op.settings.mask != walk_bus.effective_mask ||
        op.settings.tie_rule != config_bus.active.tie_rule || op.settings.rank != config_bus.active.rank) begin
      fail("op settings differ from the active ones");
    end
    if (item.kind == OP_INIT || item.kind == OP_SWEEP) begin
      if (op.venue != '0 || op.stamp != '0 || op.gap || op.quote != '0) begin
        fail("walker op carries live fields");
      end
      return;
    end

    // Check the live op against the popped entry
    if (op.venue != item.venue || op.stamp != item.entry.stamp || op.gap != item.entry.gap) begin
      fail("live op fields differ from the entry");
    end
    if (item.kind == OP_CLEAR && op.quote != '0) begin
      fail("clear op carries a quote");
    end
    if (item.kind == OP_UPDATE && (op.quote.quote_time != item.entry.stamp ||
        op.quote.bid_price != item.entry.bid_price || op.quote.ask_price != item.entry.ask_price ||
        op.quote.bid_size != item.entry.bid_size || op.quote.ask_size != item.entry.ask_size)) begin
      fail("update op quote differs from the entry");
    end

    // Check per-venue arrival order
    if (int'(item.entry.bid_price) != issued_id[item.venue]) begin
      fail($sformatf("venue %0d issued entry %0d, expected %0d", item.venue, item.entry.bid_price,
                     issued_id[item.venue]));
    end
    issued_id[item.venue] = int'(item.entry.bid_price) + 1;

    // Check stamp order among conforming venues
    if (ref_conforming[item.venue]) begin
      longint stamp;
      stamp = longint'(item.entry.stamp);
      if (order_started && (stamp < last_stamp || (stamp == last_stamp && int'(item.venue) <= last_venue))) begin
        fail($sformatf("venue %0d stamp %0d issued after venue %0d stamp %0d", item.venue, stamp,
                       last_venue, last_stamp));
      end
      order_started = 1'b1;
      last_stamp = stamp;
      last_venue = int'(item.venue);
    end
    if (cycle - item.accepted > worst_latency[item.venue]) begin
      worst_latency[item.venue] = cycle - item.accepted;
    end
  endtask

  // Reset and clear every model
  task automatic reset_all(int init_cycles, int reset_cycles);
    rst_n <= 1'b0;
    @(posedge clk);
    rng_state = 32'h1234_5678 + 32'(init_cycles * 7919 + reset_cycles);
    traffic_state = 32'h9E37_79B9 + 32'(init_cycles * 104729 + reset_cycles);
    for (int v = 0; v < VENUES; v++) begin
      stored[v].delete();
      credit_view[v].delete();
      plan[v].delete();
      pool_plan[v].delete();
      spare_view[v]   = 0;
      last_lapse[v]   = -1;
      spec_conform[v] = 1'b1;
      release_cycle[v].delete();
      snapshot[v].delete();
      released[v] = 0;
      next_id[v] = 0;
      issued_id[v] = 0;
      dropped[v] = 0;
      traffic[v] = TRAFFIC_OFF;
      rate[v] = 0;
      bucket[v] = 0;
      script_period[v] = 0;
      script_phase[v] = 0;
      ref_balance[v] = SHARE_UNIT * RESET_CREDIT_MAX;
      ref_conforming[v] = 1'b1;
      worst_latency[v] = 0;
      live_grants[v] = 0;
      grant_wait_min[v] = NEVER;
      grant_wait_max[v] = 0;
      late_after_view[v] = 1'b0;
      spec_late[v] = 1'b0;
      min_balance[v] = 1 << 30;
    end
    expected.delete();
    return_due.delete();
    auto_refill = 1'b1;
    work_judged = 1'b1;
    conforming_spare_free = 1'b0;
    traffic_on = 1'b0;
    init_active = 1'b1;
    init_left = init_cycles;
    init_symbol = '0;
    sweep_active = 1'b0;
    sweep_left = 0;
    sweep_symbol = '0;
    returned_next = 2'd0;
    egress_hold = 1'b0;
    hold_percent = 0;
    ref_outstanding = 0;
    ref_phase = 0;
    other_grants = 0;
    order_started = 1'b0;
    covered_issued = 1'b0;
    spec_worst_isolation = 0;
    spec_worst_lapsed = 0;
    switch_waiting = 0;
    spare_pop_covered = 0;
    late_release_seen = 0;
    spare_hold_seen = 0;
    root_pass_seen = 0;
    spare_releases = 0;
    worst_isolation = 0;
    slots_seen = 0;
    sweep_ops = 0;
    live_slots_idle = 0;
    live_slots_overdue = 0;
    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic set_config(int share_all, int credit_max_all);
    for (int v = 0; v < gz_pkg::NUM_VENUES; v++) begin
      config_bus.active.share[v] = SHARE_W'(share_all);
      config_bus.active.credit_max[v] = CREDIT_MAX_W'(credit_max_all);
      config_bus.active.rank[v] = rank_t'(v);
      config_bus.active.pool_limit[v] = POOL_LIMIT_W'(POOL_LIMIT);
    end
    config_bus.active.tie_rule = TIE_SIZE_TIME_RANK;
    config_bus.active.venue_mask = '1;
    config_bus.active.stale_timeout = '0;
  endtask

  task automatic wait_init();
    while (init_active) begin
      @(negedge clk);
    end
    @(negedge clk);
  endtask

  task automatic drain(int limit);
    int waited;
    traffic_on = 1'b0;
    waited = 0;
    while (waited < limit) begin
      bit busy;
      busy = (expected.size() != 0);
      for (int v = 0; v < VENUES; v++) begin
        busy |= (stored[v].size() != 0);
      end
      if (!busy) begin
        break;
      end
      @(negedge clk);
      waited++;
    end
    for (int v = 0; v < VENUES; v++) begin
      if (stored[v].size() != 0) begin
        fail($sformatf("venue %0d still holds %0d entries after the drain", v, stored[v].size()));
      end
      if (issued_id[v] != next_id[v]) begin
        fail($sformatf("venue %0d issued %0d of %0d entries", v, issued_id[v], next_id[v]));
      end
    end
  endtask

  task automatic finish_test(string name);
    $display("  live slots idle while an entry accepted %0d or more cycles earlier waited: %0d%s (oldest entry at an idle live slot accepted %0d cycles earlier)",
             GRANT_LATENCY, test_overdue, work_judged ? "" : ", not judged", test_idle_age);
    test_overdue = 0;
    test_idle_age = 0;
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, test_errors);
    end
    test_errors = 0;
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Give venues from first up random traffic at one rate
  task automatic random_traffic(int first, int venue_rate);
    for (int v = first; v < VENUES; v++) begin
      traffic[v] = TRAFFIC_RANDOM;
      rate[v] = venue_rate;
    end
  endtask

  // Fail for each venue from first up that left its share
  function automatic void expect_conforming(int first, string what);
    for (int v = first; v < VENUES; v++) begin
      if (!ref_conforming[v]) begin
        fail($sformatf("venue %0d %s", v, what));
      end
    end
  endfunction

  // Init ops come first, one a cycle
  task automatic test_init();
    $display("test init: 300 init ops, then idle");
    set_config(14, 8);
    reset_all(300, 2);
    wait_init();
    run_cycles(20);
    if (init_symbol != symbol_t'(300)) begin
      fail("init did not cover every symbol");
    end
    drain(100);
    finish_test("init");
  endtask

  // Every venue within its share: exact stamp order
  task automatic test_conforming(int cycles);
    $display("test conforming: 16 venues within shares for %0d cycles", cycles);
    set_config(14, 8);
    reset_all(40, 3);
    random_traffic(0, 3500);
    wait_init();
    traffic_on = 1'b1;
    run_cycles(cycles);
    drain(2000);
    expect_conforming(0, "left its share in a conforming test");
    $display("  issued %0d entries, worst isolation count %0d", sum_issued(), worst_isolation);
    finish_test("conforming");
  endtask

  function automatic int sum_issued();
    int total;
    total = 0;
    for (int v = 0; v < VENUES; v++) begin
      total += issued_id[v];
    end
    return total;
  endfunction

  // Sweep cadence under egress backpressure
  task automatic test_sweep_backpressure(int cycles);
    $display("test sweep_backpressure: sweep with egress held %0d%% of cycles", 30);
    set_config(14, 8);
    reset_all(40, 1);
    random_traffic(0, 4000);
    traffic[3] = TRAFFIC_FLOOD;
    wait_init();
    sweep_active = 1'b1;
    sweep_left = 1000;
    hold_percent = 30;
    traffic_on = 1'b1;
    run_cycles(cycles);
    hold_percent = 0;
    egress_hold = 1'b0;
    drain(4000);
    $display("  slots %0d, sweep ops %0d, live grants to venue 3: %0d", slots_seen, sweep_ops,
             live_grants[3]);
    if (sweep_ops == 0) begin
      fail("no sweep op issued");
    end
    finish_test("sweep_backpressure");
  endtask

  // Backlog token released between fresh entries of two conforming venues
  task automatic test_flood_key();
    longint base;
    longint venue1_issue;
    longint venue8_issue;
    $display("test flood_key: venue 0 releases a backlog token between fresh entries of venues 1 and 8");
    set_config(14, 8);
    config_bus.active.share[0] = '0;
    config_bus.active.credit_max[0] = 5'd1;
    reset_all(40, 2);
    wait_init();

    // Land the pool entries by hand, at cycles that the ingress would not
    // give them, so idle live slots are counted but not judged
    auto_refill = 1'b0;
    work_judged = 1'b0;
    base = cycle;
    while (cycle < base + 96) begin
      @(negedge clk);
    end

    // Venue 0 holds an old entry landing in cycle 100, with more in the pool
    while (cycle < base + 98) begin
      @(negedge clk);
    end
    accept(0, longint'(time_ns) - 88, base + 100, 1'b1);
    accept(1, longint'(time_ns), cycle + longint'(RELEASE_DELAY), 1'b0);
    @(negedge clk);
    accept(0, longint'(time_ns) - 88, base + 200, 1'b1);
    accept(8, longint'(time_ns), cycle + longint'(RELEASE_DELAY), 1'b0);
    venue1_issue = -1;
    venue8_issue = -1;
    while (cycle < base + 220) begin
      @(negedge clk);
      if (op_bus.valid && op_bus.op.venue == 4'd1 && venue1_issue < 0) begin
        venue1_issue = cycle;
      end
      if (op_bus.valid && op_bus.op.venue == 4'd8 && venue8_issue < 0) begin
        venue8_issue = cycle;
      end
    end
    $display("  venue 1 (stamp 98) issued in cycle %0d, venue 8 (stamp 99) in cycle %0d",
             venue1_issue - base, venue8_issue - base);
    if (venue1_issue < 0 || venue8_issue < 0 || venue1_issue > venue8_issue) begin
      fail("the quote stamped 99 was issued before the one stamped 98");
    end
    drain(200);
    finish_test("flood_key");
  endtask

  // Conforming venues keep their credit through a sweep
  task automatic test_sweep_credit(int cycles);
    $display("test sweep_credit: 15 venues at 2.67%% of cycles, SHARE 7, venue 0 floods, sweep runs");
    set_config(7, 8);
    config_bus.active.share[0] = SHARE_W'(224 - 7 * (VENUES - 1));
    reset_all(40, 2);
    traffic[0] = TRAFFIC_FLOOD;
    for (int v = 1; v < VENUES; v++) begin
      traffic[v] = TRAFFIC_SCRIPT;
      script_period[v] = 9600;
      script_phase[v] = (v * 640) % 9600;
    end
    wait_init();
    conforming_spare_free = 1'b1;
    sweep_active = 1'b1;
    sweep_left = 1 << 30;
    traffic_on = 1'b1;
    run_cycles(cycles);
    sweep_active = 1'b0;
    drain(4000);
    expect_conforming(1, "ran out of credit during the sweep");
    $display("  lowest conforming balance %0d, sweep ops %0d, venue 0 grants %0d", lowest_balance(1),
             sweep_ops, live_grants[0]);
    finish_test("sweep_credit");
  endtask

  function automatic int lowest_balance(int first);
    int lowest;
    lowest = 1 << 30;
    for (int v = first; v < VENUES; v++) begin
      if (min_balance[v] < lowest) begin
        lowest = min_balance[v];
      end
    end
    return lowest;
  endfunction

  // Isolation figure: the same conforming load with and without a flood
  longint unloaded_worst[VENUES];

  task automatic run_isolation(bit flood, int cycles, int seed);
    set_config(7, 8);
    config_bus.active.share[0] = SHARE_W'(224 - 7 * (VENUES - 1));
    reset_all(40, 2);
    rng_state = 32'(seed) * 32'd2654435761 + 32'd1;
    traffic_state = 32'(seed) * 32'd40503 + 32'd7;
    traffic[0] = flood ? TRAFFIC_FLOOD : TRAFFIC_OFF;
    random_traffic(1, 65536 * 40 / 100 / (VENUES - 1));
    wait_init();
    traffic_on = 1'b1;
    run_cycles(cycles);
    traffic_on = 1'b0;
    drain(8000);
  endtask

  task automatic test_isolation(int cycles);
    longint extra;
    int extra_venue;
    longint total_live;
    $display("test isolation: 15 venues at 40%% within shares, with and without venue 0 flooding");
    run_isolation(1'b0, cycles, 11);
    for (int v = 0; v < VENUES; v++) begin
      unloaded_worst[v] = worst_latency[v];
    end
    run_isolation(1'b1, cycles, 11);
    expect_conforming(1, "did not stay within its share");
    extra = 0;
    extra_venue = 0;
    for (int v = 1; v < VENUES; v++) begin
      if (worst_latency[v] - unloaded_worst[v] > extra) begin
        extra = worst_latency[v] - unloaded_worst[v];
        extra_venue = v;
      end
    end
    total_live = 0;
    for (int v = 0; v < VENUES; v++) begin
      total_live += live_grants[v];
    end
    $display("  worst extra latency %0d cycles (venue %0d, target 48), worst isolation count %0d (bound %0d)",
             extra, extra_venue, worst_isolation, (LEVELS + 2) + (2 * LEVELS + 1));
    $display("  idle live slots %0d, of which %0d while an entry accepted %0d or more cycles earlier waited",
             live_slots_idle, live_slots_overdue, GRANT_LATENCY);
    $display("  venue 0 took %0d of %0d slots (%0d.%01d%%, target 59%%), dropped %0d", live_grants[0],
             slots_seen, live_grants[0] * 100 / slots_seen, (live_grants[0] * 1000 / slots_seen) % 10,
             dropped[0]);
    if (extra > 48) begin
      fail("conforming latency grew by more than 48 cycles");
    end
    if (live_grants[0] * 100 < slots_seen * 59) begin
      fail("venue 0 got less than 59% of slots");
    end
    finish_test("isolation");
  endtask

  // Reset in mid-traffic, then traffic in the first cycles after it
  task automatic test_reset_mid_traffic();
    $display("test reset_mid_traffic: reset during a flood, then traffic right after init");
    set_config(14, 8);
    reset_all(40, 2);
    random_traffic(0, 5000);
    traffic[5] = TRAFFIC_FLOOD;
    wait_init();
    traffic_on = 1'b1;
    run_cycles(517);
    reset_all(30, 1);
    if (op_bus.valid || queue_bus.pop_valid || dut.u_issue.outstanding != '0 || credit_bus.issue) begin
      fail("outputs active in the first cycle after reset");
    end
    random_traffic(0, 5000);
    while (init_active) begin
      @(negedge clk);
    end
    traffic_on = 1'b1;
    run_cycles(600);
    drain(3000);
    finish_test("reset_mid_traffic");
  endtask

  // A conforming venue runs out of credit while its credit token waits
  // Venue 0 streams credit tokens with a short gap near venue 8's entry, so
  // the credit tree stays busy. Venue 9 spends its one credit on the entry
  // after venue 8's and releases a spare token for the next, which climbs the
  // spare tree while the credit token still waits, and the spare root must
  // hold it until that credit token has been granted.
  task automatic test_spare_after_conforming();
    longint base;
    int reached;
    int early;
    int held;
    $display(
        "test spare_after_conforming: venue 9 turns to spare tokens while its credit token waits");
    reached = 0;
    early   = 0;
    held    = 0;
    for (int gap = 1; gap <= 4; gap++) begin
      for (int lead = 0; lead <= 2; lead++) begin
        set_config(0, 8);
        config_bus.active.share[0] = SHARE_W'(200);
        config_bus.active.share[8] = SHARE_W'(14);
        config_bus.active.credit_max[9] = CREDIT_MAX_W'(1);
        reset_all(40, 2);
        wait_init();
        base = cycle + 4;

        // Plan the arrivals of venues 0, 8 and 9
        for (int c = 0; c < 24; c++) begin
          if (c < 10 + lead || c >= 10 + lead + gap) begin
            plan[0].push_back(base + longint'(c));
          end
        end
        plan[8].push_back(base + 10);
        plan[9].push_back(base + 11);
        plan[9].push_back(base + 12);
        traffic[0] = TRAFFIC_PLAN;
        traffic[8] = TRAFFIC_PLAN;
        traffic[9] = TRAFFIC_PLAN;
        traffic_on = 1'b1;
        run_cycles(60);
        drain(500);
        reached += int'(switch_waiting != 0);
        early += spare_pop_covered;
        held += spare_hold_seen;
        $display(
            "  gap %0d lead %0d: spare releases beside a waiting conforming token %0d, live slots with the spare root held %0d, covered entries issued by a spare grant %0d",
            gap, lead, switch_waiting, spare_hold_seen, spare_pop_covered);
      end
    end
    if (reached == 0) begin
      fail("no venue released a spare token while its conforming credit token waited");
    end
    if (held == 0) begin
      fail("the spare root was never held for an on-time credit token");
    end
    if (early != 0) begin
      fail($sformatf("%0d covered entries were issued by spare grants", early));
    end
    finish_test("spare_after_conforming");
  endtask

  // A venue leaves its backlog with late credit tokens still in the tree
  // Venue 1 has one entry on its overflow path, landing in cycle 8, and then
  // direct entries, while the older tokens of venues 8 to 15 hold the root.
  // Venue 1 is no longer backlogged once its pool entry is issued and its
  // entries are released, but it does not conform while its late credit
  // tokens wait. Venue 2 then releases a fresh conforming token, which must
  // wait for no more than the bound that counts venue 1 as not conforming.
  task automatic test_conforming_again();
    longint base;
    int reached;
    $display(
        "test conforming_again: venue 1 leaves its backlog with late credit tokens in the tree");
    reached = 0;
    for (int direct = 7; direct <= 10; direct++) begin
      for (int fresh = 22; fresh <= 34; fresh += 3) begin
        set_config(0, 8);
        config_bus.active.share[1] = SHARE_W'(200);
        reset_all(40, 2);
        wait_init();
        base = cycle + 4;

        // Plan the arrivals
        for (int v = 8; v < VENUES; v++) begin
          plan[v].push_back(base);
          plan[v].push_back(base + 1);
          traffic[v] = TRAFFIC_PLAN;
        end
        pool_plan[1].push_back(base + 2);
        for (int i = 0; i < direct; i++) begin
          plan[1].push_back(base + 9 + longint'(i));
        end
        plan[2].push_back(base + longint'(fresh));
        traffic[1] = TRAFFIC_PLAN;
        traffic[2] = TRAFFIC_PLAN;
        traffic_on = 1'b1;
        run_cycles(80);
        drain(500);
        reached += int'(late_release_seen != 0);
        $display(
            "  %0d direct entries, fresh entry at %0d: releases beside late credit tokens of a venue no longer backlogged %0d, worst count %0d (N = %0d)",
            direct, fresh, late_release_seen, spec_worst_isolation, spec_worst_lapsed);
      end
    end
    if (reached == 0) begin
      fail("no conforming token was released while a venue no longer backlogged had late credit tokens waiting");
    end
    finish_test("conforming_again");
  endtask

  // One venue alone, far past its credit
  // Venue 4 sends 25 entries on consecutive cycles and turns from credit to
  // spare tokens and back. Each entry must be granted exactly the grant
  // latency after its acceptance, so the grants come on 25 consecutive cycles.
  task automatic test_one_venue_burst();
    longint base;
    $display("test one_venue_burst: venue 4 alone sends 25 entries on consecutive cycles");
    set_config(14, 8);
    reset_all(40, 2);
    wait_init();
    base = cycle + 4;
    for (int c = 0; c < 25; c++) begin
      plan[4].push_back(base + longint'(c));
    end
    traffic[4] = TRAFFIC_PLAN;
    traffic_on = 1'b1;
    run_cycles(60);
    drain(500);
    $display("  venue 4: %0d grants, %0d spare tokens, %0d to %0d cycles from acceptance to grant (expected %0d)",
             live_grants[4], spare_releases, grant_wait_min[4], grant_wait_max[4], GRANT_LATENCY);
    if (live_grants[4] != 25) begin
      fail($sformatf("venue 4 was granted %0d of its 25 entries", live_grants[4]));
    end
    if (spare_releases == 0) begin
      fail("venue 4 never ran out of credit");
    end
    if (grant_wait_min[4] != GRANT_LATENCY || grant_wait_max[4] != GRANT_LATENCY) begin
      fail("an entry of venue 4 was not granted exactly the grant latency after its acceptance");
    end
    finish_test("one_venue_burst");
  endtask

  // Bursts above the shares
  // Venues 0 to 7 each send 10 entries on consecutive cycles every 100 cycles,
  // at a random phase of their own, 0.8 entries a cycle in all.
  task automatic test_eight_bursts(int cycles);
    longint base;
    longint total;
    longint worst;
    int lost;
    $display("test eight_bursts: venues 0 to 7 send bursts of 10 every 100 cycles for %0d cycles", cycles);
    set_config(14, 8);
    reset_all(40, 2);
    wait_init();
    base = cycle + 4;
    for (int v = 0; v < 8; v++) begin
      longint phase;
      phase = longint'(rand_below(100));
      for (longint start = base + phase; start + 10 <= base + longint'(cycles); start += 100) begin
        for (int c = 0; c < 10; c++) begin
          plan[v].push_back(start + longint'(c));
        end
      end
      traffic[v] = TRAFFIC_PLAN;
    end
    traffic_on = 1'b1;
    run_cycles(cycles + 20);
    drain(2000);

    // Report and judge
    total = 0;
    worst = 0;
    lost = 0;
    for (int v = 0; v < 8; v++) begin
      total += live_grants[v];
      lost += dropped[v];
      if (grant_wait_max[v] > worst) begin
        worst = grant_wait_max[v];
      end
    end
    $display("  %0d grants, %0d spare tokens, %0d dropped, longest wait for a grant %0d cycles, %0d idle live slots",
             total, spare_releases, lost, worst, live_slots_idle);
    if (lost != 0) begin
      fail($sformatf("%0d entries were dropped", lost));
    end
    if (spare_releases == 0) begin
      fail("no venue ran out of credit");
    end
    finish_test("eight_bursts");
  endtask

  // A lone head passes a busy sibling by its floor
  // Venue 0 streams credit tokens on the left of the root with a gap, and
  // venue 8 sends one entry into the gap from the right. While venue 8's
  // token stands alone at the root, venue 0's later tokens still climb on the
  // left, and their floor lets venue 8's token pass. Every entry must be
  // granted exactly the grant latency after its acceptance.
  task automatic test_lone_head_floor();
    longint base;
    int passed_root;
    $display("test lone_head_floor: venue 8 sends one entry into a gap of venue 0's stream");
    passed_root = 0;
    for (int gap = 1; gap <= 4; gap++) begin
      set_config(0, 8);
      config_bus.active.share[0] = SHARE_W'(200);
      config_bus.active.share[8] = SHARE_W'(14);
      reset_all(40, 2);
      wait_init();
      base = cycle + 4;
      for (int c = 0; c < 24; c++) begin
        if (c < 10 || c >= 10 + gap) begin
          plan[0].push_back(base + longint'(c));
        end
      end
      plan[8].push_back(base + 10);
      traffic[0] = TRAFFIC_PLAN;
      traffic[8] = TRAFFIC_PLAN;
      traffic_on = 1'b1;
      run_cycles(60);
      drain(500);
      passed_root += root_pass_seen;
      $display("  gap %0d: venue 8 granted %0d cycles after acceptance, venue 0 after %0d to %0d, lone-head passes at the root %0d",
               gap, grant_wait_max[8], grant_wait_min[0], grant_wait_max[0], root_pass_seen);
      if (live_grants[8] != 1 || grant_wait_max[8] != GRANT_LATENCY) begin
        fail($sformatf("with a gap of %0d, venue 8 was not granted %0d cycles after its acceptance", gap,
                       GRANT_LATENCY));
      end
      if (grant_wait_min[0] != GRANT_LATENCY || grant_wait_max[0] != GRANT_LATENCY) begin
        fail($sformatf("with a gap of %0d, an entry of venue 0 was not granted %0d cycles after its acceptance",
                       gap, GRANT_LATENCY));
      end
    end
    if (passed_root == 0) begin
      fail("venue 8's token never passed alone at the root while venue 0's tokens climbed");
    end
    finish_test("lone_head_floor");
  endtask

  // A lone left head passes an open right floor one below its key
  // The plan is a bounded work conservation counterexample at 4 venues, with
  // venues 2 and 3 moved to venues 8 and 9 so that each pair of siblings and
  // each side of the root stays the same. Venue 9 loses a tie to venue 8 and
  // holds an entry for a cycle, so its right floor at the root is the key of
  // its entry stamped base + 2, and open. Venue 0's token stamped base + 3 then
  // stands alone at the left of the root while venue 9's next token climbs on
  // the right. Venues 0 and 8 run out of credit, and the spare root holds venue
  // 0's spare token for that credit token. Venue 0 must be granted in the slot
  // after venue 9's entry stamped base + 2, when its entry is 9 cycles old.
  task automatic test_open_right_floor();
    longint base;
    longint venue9_third;
    longint venue0_first;
    $display("test open_right_floor: venue 0's token one past an open right floor stands alone at the root");
    set_config(0, 8);
    config_bus.active.credit_max[0] = CREDIT_MAX_W'(1);
    config_bus.active.credit_max[8] = CREDIT_MAX_W'(1);
    config_bus.active.credit_max[9] = CREDIT_MAX_W'(7);
    reset_all(40, 2);
    wait_init();
    base = cycle + 4;

    // Plan the arrivals of venues 0, 1, 8 and 9
    plan[8].push_back(base);
    plan[8].push_back(base + 4);
    for (int c = 0; c < 8; c++) begin
      if (c < 3 || c >= 5) begin
        plan[9].push_back(base + longint'(c));
      end
    end
    for (int c = 3; c < 5; c++) begin
      plan[0].push_back(base + longint'(c));
      plan[1].push_back(base + longint'(c));
    end
    traffic[0] = TRAFFIC_PLAN;
    traffic[1] = TRAFFIC_PLAN;
    traffic[8] = TRAFFIC_PLAN;
    traffic[9] = TRAFFIC_PLAN;
    traffic_on = 1'b1;

    // Note venue 9's third grant and venue 0's first
    watch_nth_grant(base + 40, 9, 3, 0, venue9_third, venue0_first);
    drain(500);
    $display("  venue 9's third grant in cycle %0d, venue 0's first in cycle %0d (%0d cycles after acceptance), spare root held in %0d live slots",
             venue9_third - base, venue0_first - base, venue0_first - base - 3, spare_hold_seen);
    if (venue9_third < 0 || venue0_first != venue9_third + 1) begin
      fail("venue 0's token was not granted in the slot after venue 9's entry stamped base + 2");
    end
    if (live_grants[0] != 2 || live_grants[1] != 2 || live_grants[8] != 2 || live_grants[9] != 6) begin
      fail("an entry of the plan was not granted");
    end
    if (spare_hold_seen == 0) begin
      fail("the spare root was never held for an on-time credit token");
    end
    finish_test("open_right_floor");
  endtask

  // A lone left head waits beside a right floor held back by a held leaf
  // The plan is the second bounded work conservation counterexample at 4
  // venues, moved to venues 1, 8 and 9 as in open_right_floor. Venue 9 loses
  // a tie to venue 8 and holds its entry stamped base + 2 for a cycle, so its
  // leaf floors at that key, open, when it releases it, although nothing of
  // venue 9 follows. Venue 1's entry stamped base + 4 then stands alone at the
  // left of the root while venue 8's entry stamped base + 5 climbs on the
  // right, and every older token has been granted. It must be granted in the
  // slot after venue 9's entry stamped base + 2, exactly the grant latency
  // after its acceptance.
  task automatic test_held_right_floor();
    longint base;
    longint venue9_third;
    longint venue1_first;
    $display("test held_right_floor: venue 1's token two past a held right floor stands alone at the root");
    set_config(0, 8);
    reset_all(40, 2);
    wait_init();
    base = cycle + 4;

    // Plan the arrivals of venues 1, 8 and 9
    plan[8].push_back(base);
    plan[8].push_back(base + 5);
    for (int c = 0; c < 3; c++) begin
      plan[9].push_back(base + longint'(c));
    end
    plan[1].push_back(base + 4);
    traffic[1] = TRAFFIC_PLAN;
    traffic[8] = TRAFFIC_PLAN;
    traffic[9] = TRAFFIC_PLAN;
    traffic_on = 1'b1;

    // Note venue 9's third grant and venue 1's first
    watch_nth_grant(base + 40, 9, 3, 1, venue9_third, venue1_first);
    drain(500);
    $display("  venue 9's third grant in cycle %0d, venue 1's first in cycle %0d (%0d cycles after acceptance)",
             venue9_third - base, venue1_first - base, venue1_first - base - 4);
    if (venue9_third < 0 || venue1_first != venue9_third + 1 ||
        venue1_first != base + 4 + longint'(GRANT_LATENCY)) begin
      fail($sformatf("venue 1's token was not granted in the slot after venue 9's entry stamped base + 2, %0d cycles after its acceptance",
                     GRANT_LATENCY));
    end
    if (live_grants[1] != 1 || live_grants[8] != 2 || live_grants[9] != 3) begin
      fail("an entry of the plan was not granted");
    end
    finish_test("held_right_floor");
  endtask

  // Note the cycles of one venue's nth grant and another's first
  task automatic watch_nth_grant(input longint stop, input int leader, input int count,
                                 input int follower, output longint nth, output longint first);
    int grants;
    nth = -1;
    first = -1;
    grants = 0;
    while (cycle < stop) begin
      @(negedge clk);
      if (queue_bus.pop_valid && queue_bus.pop_venue == 4'(leader)) begin
        grants++;
        if (grants == count) begin
          nth = cycle;
        end
      end
      if (queue_bus.pop_valid && queue_bus.pop_venue == 4'(follower) && first < 0) begin
        first = cycle;
      end
    end
  endtask

  // A lone left head waits a cycle on a right floor left behind by a spare release
  // The plan is the bounded work conservation counterexample at 4 venues,
  // taken to 16 venues. Venues 1 to 7 and 9 each send one entry beside venue
  // 8's first. The left ones win the tie at the root and venue 9 takes a place
  // on venue 8's path, so venue 8's tokens back up and its leaf holds its entry
  // stamped base + 7, the last of its 8 credits, with the entry stamped base +
  // 8 releasable behind it. When the leaf releases base + 7 it floors at that
  // key, open, and in the next cycle it sends base + 8 to the spare tree. The
  // floor reaches the root's right child as venue 8's token keyed base + 7
  // leaves it, while venue 0's on-time token stamped base + 9 is the lone left
  // head and venue 12's entry stamped base + 19 keeps the right side pending.
  // Venue 0's spare token stamped base + 10 already waits at the spare root.
  // Grant order puts venue 0's entry stamped base + 9 in the slot after venue
  // 8's eighth grant, because every older token has been granted by then.
  task automatic test_stale_right_floor();
    longint base;
    longint venue8_eighth;
    longint venue0_first;
    $display("test stale_right_floor: venue 0's token two past a right floor that a spare release left behind stands alone at the root");
    set_config(0, 8);
    config_bus.active.credit_max[0] = CREDIT_MAX_W'(1);
    reset_all(40, 2);
    wait_init();
    base = cycle + 4;

    // Plan the arrivals of venues 0 to 9 and 12
    for (int v = 1; v <= 9; v++) begin
      plan[v].push_back(base);
      traffic[v] = TRAFFIC_PLAN;
    end
    for (int c = 1; c < 9; c++) begin
      plan[8].push_back(base + longint'(c));
    end
    plan[0].push_back(base + 9);
    plan[0].push_back(base + 10);
    plan[12].push_back(base + 19);
    traffic[0] = TRAFFIC_PLAN;
    traffic[12] = TRAFFIC_PLAN;
    traffic_on = 1'b1;

    // Note venue 8's eighth grant and venue 0's first
    watch_nth_grant(base + 40, 8, 8, 0, venue8_eighth, venue0_first);
    drain(500);
    $display("  venue 8's eighth grant in cycle %0d, venue 0's first in cycle %0d (%0d cycles after acceptance), spare releases %0d",
             venue8_eighth - base, venue0_first - base, venue0_first - base - 9, spare_releases);
    if (venue8_eighth < 0 || venue0_first != venue8_eighth + 1) begin
      fail("venue 0's entry stamped base + 9 was not issued in the slot after venue 8's entry stamped base + 7");
    end
    for (int v = 1; v <= 9; v++) begin
      if (live_grants[v] != ((v == 8) ? 9 : 1)) begin
        fail($sformatf("venue %0d was granted %0d times", v, live_grants[v]));
      end
    end
    if (live_grants[0] != 2 || live_grants[12] != 1) begin
      fail("an entry of venue 0 or 12 was not granted");
    end
    if (spare_releases != 2) begin
      fail($sformatf("%0d spare releases, expected one each from venues 0 and 8", spare_releases));
    end
    finish_test("stale_right_floor");
  endtask

  initial begin
    errors = 0;
    test_errors = 0;
    test_overdue = 0;
    test_idle_age = 0;
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    config_bus.epoch = 16'h0005;
    config_bus.commit = 1'b0;
    config_bus.halt = '0;
    config_bus.resync = '0;
    walk_bus.effective_mask = 16'hBEEF;
    set_config(14, 8);

    // Run one test when asked, otherwise the unit suite
    if ($value$plusargs("UNIT_TEST=%s", unit_test)) begin
      case (unit_test)
        "spare_after_conforming": test_spare_after_conforming();
        "conforming_again": test_conforming_again();
        "one_venue_burst": test_one_venue_burst();
        "eight_bursts": test_eight_bursts(10000);
        "lone_head_floor": test_lone_head_floor();
        "open_right_floor": test_open_right_floor();
        "held_right_floor": test_held_right_floor();
        "stale_right_floor": test_stale_right_floor();
        default: fail($sformatf("unknown unit test %s", unit_test));
      endcase
      if (passed + failed == 0) begin
        failed++;
      end
    end else begin
      test_init();
      test_conforming(4000);
      test_sweep_backpressure(3000);
      test_flood_key();
      test_sweep_credit(20000);
      test_isolation(20000);
      test_reset_mid_traffic();
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("sequencer unit tests failed");
    end
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
