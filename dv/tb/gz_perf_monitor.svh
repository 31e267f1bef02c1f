// Latency and throughput measurement

class gz_perf_monitor;
  typedef struct {
    int cycle;
    int unsigned symbol;
    longint unsigned stamp;
    int serial;
  } arrival_t;

  arrival_t arrivals[NUM_VENUES][$];
  longint updates;
  longint heartbeats;
  int first_accept = -1;
  int last_accept = -1;
  longint beats;
  longint live_beats;
  longint sweep_beats;
  longint venue_live[NUM_VENUES];
  int first_beat = -1;
  int last_beat = -1;
  longint matched;
  longint unmatched;
  longint latency_sum;
  int latency_max = -1;
  int venue_latency_max[NUM_VENUES];

  // Updates applied to the quote table, and the cycles between them
  typedef enum int {
    GAP_SWEEP,
    GAP_CLOSED,
    GAP_HELD,
    GAP_IDLE,
    GAP_WAITING
  } gap_cause_e;

  typedef struct {
    int first;
    int last;
    gap_cause_e cause;
    int waiting;
    bit [15:0] venue_ready;
    bit egress_valid;
    bit egress_ready;
  } gap_run_t;

  localparam int GAP_CAUSES = 5;
  localparam int HELD_REACH = 8;
  localparam int GAP_PRINT_LIMIT = 20;

  longint applied;
  int first_applied = -1;
  int last_applied = -1;
  int reach = -1;
  int last_held = -1;
  bit held_backlog;
  int waiting[$];
  longint gap_count[GAP_CAUSES];
  longint open_count[GAP_CAUSES];
  gap_run_t open_runs[$];
  gap_run_t gap_runs[$];
  longint gap_run_total;
  longint open_run_count;
  int last_gap = -1;
  gap_cause_e last_gap_cause;
  real update_rate_min = -1.0;
  bit update_rate_ideal;
  longint ideal_updates;
  longint ideal_cycles;

  // Refilled entries released after their venue's overflow path emptied
  localparam int LATE_REFILL_PRINT_LIMIT = 10;
  longint late_refills[NUM_VENUES];
  longint spare_releases[NUM_VENUES];
  int late_refill_printed;
  int late_refill_venue = -1;

  // Egress idle while an update that publishes has waited past the fixed latency
  typedef struct {
    int first;
    int last;
    int waiting;
    int oldest_venue;
    int oldest_cycle;
  } idle_run_t;

  localparam int IDLE_PRINT_LIMIT = 20;
  int work_latency = -1;
  int accept_cycle[$];
  int accept_venue[$];
  int leave_cycle[$];
  bit port_beat[$];
  bit port_ready[$];
  int first_sweep_beat = -1;
  longint work_idle;
  longint work_busy;
  idle_run_t idle_runs[$];
  longint idle_run_total;

  function new();
    for (int venue = 0; venue < NUM_VENUES; venue++) venue_latency_max[venue] = -1;
    if (!$value$plusargs("UPDATE_RATE_MIN=%f", update_rate_min)) update_rate_min = -1.0;
    update_rate_ideal = $test$plusargs("UPDATE_RATE_IDEAL");
    if (!$value$plusargs("LATE_REFILL_VENUE=%d", late_refill_venue)) late_refill_venue = -1;
    if (!$value$plusargs("WORK_LATENCY=%d", work_latency)) work_latency = -1;
  endfunction

  // Figures restart with each segment of traffic
  function void restart();
    for (int venue = 0; venue < NUM_VENUES; venue++) arrivals[venue].delete();
    waiting.delete();
    open_runs.delete();
    gap_runs.delete();
    gap_run_total = 0;
    open_run_count = 0;
    last_gap = -1;
    for (int cause = 0; cause < GAP_CAUSES; cause++) begin
      gap_count[cause] = 0;
      open_count[cause] = 0;
    end
    applied = 0;
    first_applied = -1;
    last_applied = -1;
    reach = -1;
    last_held = -1;
    held_backlog = 1'b0;
    accept_cycle.delete();
    accept_venue.delete();
    leave_cycle.delete();
    port_beat.delete();
    port_ready.delete();
    first_sweep_beat = -1;
  endfunction

  function void accept(int cycle, int venue, longint unsigned stamp, record_t record);
    arrival_t arrival;
    if (record[225]) begin
      heartbeats++;
      return;
    end
    updates++;
    if (first_accept < 0) first_accept = cycle;
    last_accept = cycle;
    arrival.cycle = cycle;
    arrival.symbol = record[31:0];
    arrival.stamp = stamp;
    arrival.serial = accept_cycle.size();
    accept_cycle.push_back(cycle);
    accept_venue.push_back(venue);
    leave_cycle.push_back(-1);
    arrivals[venue].push_back(arrival);
    waiting.push_back(cycle);
  endfunction

  function string cause_name(gap_cause_e cause);
    case (cause)
      GAP_SWEEP: return "sweep";
      GAP_CLOSED: return "closed";
      GAP_HELD: return "held";
      GAP_IDLE: return "idle";
      default: return "waiting";
    endcase
  endfunction

  // Sort a cycle without an applied update by what the ports and the table showed.
  // A stall counts until egress has run empty once, because until then the
  // issue stage can be waiting for room in the egress path, which the ports
  // do not show. The sequencer can hold a waiting update back to keep stamp
  // order, so a waiting cycle is a lost slot only under full load.
  function gap_cause_e gap_cause(int cycle, bit sweep_op, bit [15:0] venue_ready);
    if (sweep_op) return GAP_SWEEP;
    if (venue_ready != '1) return GAP_CLOSED;
    if (held_backlog || (last_held >= 0 && cycle - last_held <= HELD_REACH)) return GAP_HELD;
    // Rejected and dropped records stay in the waiting list, so waiting is exact only where every record is stored
    if (waiting.size() == 0 || reach < 0 || cycle - waiting[0] < reach) return GAP_IDLE;
    return GAP_WAITING;
  endfunction

  // Take the taps of one cycle
  function void observe(int cycle, virtual gz_tb_if vif);
    if (cycle == port_beat.size()) begin
      port_beat.push_back(vif.egress_tvalid === 1'b1 && vif.egress_tready === 1'b1);
      port_ready.push_back(vif.egress_tready === 1'b1);
    end
    for (int venue = 0; venue < NUM_VENUES; venue++) begin
      if (vif.spare_release[venue] === 1'b1) spare_releases[venue]++;
      if (vif.late_refill[venue] === 1'b1) begin
        late_refills[venue]++;
        if (late_refill_printed < LATE_REFILL_PRINT_LIMIT) begin
          late_refill_printed++;
          tb_info($sformatf("venue %0d released a refilled entry after its overflow path emptied, cycle %0d", venue,
                            cycle));
        end
      end
    end
    table_cycle(cycle, vif.table_op_valid === 1'b1, vif.table_op_kind, vif.venue_tready, vif.egress_tvalid,
                vif.egress_tready);
  endfunction

  // Take the op entering the quote table in one cycle
  function void table_cycle(int cycle, bit op_valid, gz_pkg::op_kind_e op_kind, bit [15:0] venue_ready,
                            bit egress_valid, bit egress_ready);
    bit live_op;
    live_op = op_valid && (op_kind == gz_pkg::OP_UPDATE || op_kind == gz_pkg::OP_CLEAR);
    if (egress_valid && !egress_ready) begin
      last_held = cycle;
      held_backlog = 1'b1;
    end else if (!egress_valid) begin
      held_backlog = 1'b0;
    end

    // Count the update and confirm the gaps before it
    if (live_op) begin
      applied++;
      if (first_applied < 0) first_applied = cycle;
      last_applied = cycle;
      if (waiting.size() > 0) begin
        int distance = cycle - waiting.pop_front();
        if (reach < 0 || distance < reach) reach = distance;
      end
      for (int cause = 0; cause < GAP_CAUSES; cause++) begin
        gap_count[cause] += open_count[cause];
        open_count[cause] = 0;
      end
      foreach (open_runs[index]) begin
        if (gap_runs.size() < GAP_PRINT_LIMIT) gap_runs.push_back(open_runs[index]);
      end
      gap_run_total += open_run_count;
      open_run_count = 0;
      open_runs.delete();
      return;
    end

    // Note a gap inside the window, joining it to the run it continues
    if (first_applied < 0) return;
    begin
      gap_cause_e cause = gap_cause(cycle, op_valid && op_kind == gz_pkg::OP_SWEEP, venue_ready);
      bit continues = last_gap == cycle - 1 && last_gap_cause == cause;
      open_count[cause]++;
      last_gap = cycle;
      last_gap_cause = cause;
      if (continues) begin
        if (open_runs.size() > 0 && open_runs[$].last == cycle - 1) open_runs[$].last = cycle;
      end else begin
        gap_run_t run;
        open_run_count++;
        run.first = cycle;
        run.last = cycle;
        run.cause = cause;
        run.waiting = waiting.size();
        run.venue_ready = venue_ready;
        run.egress_valid = egress_valid;
        run.egress_ready = egress_ready;
        if (open_runs.size() < GAP_PRINT_LIMIT) open_runs.push_back(run);
      end
    end
  endfunction

  // Match a live beat to the oldest arrival of its venue with its symbol and stamp
  function void egress(int valid_cycle, int cycle, beat_t beat);
    bit [7:0] flags;
    int venue;
    int found;
    flags = beat_flags(beat);
    beats++;
    if (first_beat < 0) first_beat = cycle;
    last_beat = cycle;
    if (flags[FLAG_SWEEP]) begin
      sweep_beats++;
      if (first_sweep_beat < 0) first_sweep_beat = cycle;
    end
    if (!flags[FLAG_LIVE]) return;
    live_beats++;
    venue = beat_cause(beat);
    venue_live[venue]++;
    found = -1;
    for (int index = 0; index < arrivals[venue].size(); index++) begin
      arrival_t arrival = arrivals[venue][index];
      bit same_stamp;
      same_stamp = MONTAGE ? arrival.stamp == beat[191:128] : arrival.stamp[15:0] == beat[255:240];
      if (arrival.symbol[15:0] == beat[95:80] && same_stamp) begin
        found = index;
        break;
      end
    end
    if (found < 0) begin
      unmatched++;
      return;
    end
    begin
      int latency = valid_cycle - arrivals[venue][found].cycle;
      matched++;
      latency_sum += latency;
      if (latency > latency_max) latency_max = latency;
      if (latency > venue_latency_max[venue]) venue_latency_max[venue] = latency;
      leave_cycle[arrivals[venue][found].serial] = cycle;
    end
    for (int count = 0; count <= found; count++) void'(arrivals[venue].pop_front());
  endfunction

  function string rate(longint count, int first, int last);
    if (first < 0 || last < first) return "na";
    return $sformatf("%0.4f", real'(count) / real'(last - first + 1));
  endfunction

  function longint gap_total();
    longint total = 0;
    for (int cause = 0; cause < GAP_CAUSES; cause++) total += gap_count[cause];
    return total;
  endfunction

  // Start a run of idle cycles with the oldest update waiting in it
  function idle_run_t idle_run(int cycle, int count);
    idle_run_t run;
    run.first = cycle;
    run.last = cycle;
    run.waiting = count;
    run.oldest_cycle = -1;
    run.oldest_venue = -1;
    foreach (accept_cycle[serial]) begin
      if (accept_cycle[serial] + work_latency <= cycle && leave_cycle[serial] > cycle
          && (run.oldest_cycle < 0 || accept_cycle[serial] < run.oldest_cycle)) begin
        run.oldest_cycle = accept_cycle[serial];
        run.oldest_venue = accept_venue[serial];
      end
    end
    return run;
  endfunction

  // Count the egress cycles without a beat while an update that publishes
  // had waited work_latency cycles or more. That update was stored and not
  // yet granted in the slot whose op would reach egress in this cycle, so the
  // slot was left idle. A cycle is judged only when TREADY has been high for
  // work_latency cycles and egress has run empty since TREADY rose, because
  // until then the issue stage can wait for egress credits.
  function void work_conservation();
    int cycles = port_beat.size();
    int late[];
    int steady_run;
    bit settled;
    int last_idle = -2;

    // Count the updates that had waited past the latency in each cycle
    late = new[cycles + 1];
    foreach (accept_cycle[serial]) begin
      int first = accept_cycle[serial] + work_latency;
      int leave = leave_cycle[serial];
      if (leave < 0 || first >= leave || first >= cycles) continue;
      late[first]++;
      late[leave < cycles ? leave : cycles]--;
    end
    for (int cycle = 1; cycle <= cycles; cycle++) late[cycle] += late[cycle-1];

    // Judge each cycle with TREADY high long enough
    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (!port_ready[cycle]) begin
        settled = 1'b0;
        steady_run = 0;
        continue;
      end
      if (!port_beat[cycle]) settled = 1'b1;
      steady_run = settled ? steady_run + 1 : 0;
      if (steady_run <= work_latency || late[cycle] == 0) continue;
      if (port_beat[cycle]) begin
        work_busy++;
        continue;
      end
      work_idle++;
      if (cycle != last_idle + 1) begin
        idle_run_total++;
        if (idle_runs.size() < IDLE_PRINT_LIMIT) idle_runs.push_back(idle_run(cycle, late[cycle]));
      end else if (idle_runs.size() > 0 && idle_runs[$].last == cycle - 1) begin
        idle_runs[$].last = cycle;
      end
      last_idle = cycle;
    end

    // Report the runs and judge the count
    foreach (idle_runs[index]) begin
      idle_run_t run = idle_runs[index];
      $display("IDLE cycles %0d to %0d (%0d): %0d updates waiting, the oldest from venue %0d in cycle %0d",
               run.first, run.last, run.last - run.first + 1, run.waiting, run.oldest_venue, run.oldest_cycle);
    end
    if (idle_run_total > idle_runs.size())
      $display("IDLE %0d further runs not shown", idle_run_total - idle_runs.size());
    tb_info($sformatf("work conservation at %0d cycles: %0d cycles with a beat and %0d without while updates waited",
                      work_latency, work_busy, work_idle));
    if (first_sweep_beat >= 0)
      tb_error($sformatf("a sweep beat left in cycle %0d, so idle egress cycles cannot be judged", first_sweep_beat));
    if (matched == 0) tb_error("a work conservation latency was given but no update left");
    if (work_idle > 0)
      tb_error($sformatf("%0d cycles without an egress beat while an update accepted %0d or more cycles earlier had not left",
                         work_idle, work_latency));
  endfunction

  // Hold the update rate to that of a block that applies one of the updates
  // that left in every cycle while one waits. The window of such a block
  // starts at the first acceptance and ends where the last one would be
  // applied, both shifted by the same pipeline delay as the measured window.
  // Rejected and dropped records never leave, and every other update must
  // publish for the figure to hold.
  function void ideal_rate();
    int done = -1;
    int first = -1;
    ideal_updates = 0;
    foreach (accept_cycle[serial]) begin
      if (leave_cycle[serial] < 0) continue;
      if (first < 0) first = accept_cycle[serial];
      done = accept_cycle[serial] > done + 1 ? accept_cycle[serial] : done + 1;
      ideal_updates++;
    end
    if (ideal_updates == 0) begin
      tb_error("the ideal update rate needs updates that left");
      return;
    end
    ideal_cycles = done - first + 1;
    tb_info($sformatf("%0d updates applied in %0d cycles, %0d updates in %0d cycles when one is applied whenever one waits",
                      applied, last_applied - first_applied + 1, ideal_updates, ideal_cycles));
    if (applied * ideal_cycles < ideal_updates * longint'(last_applied - first_applied + 1))
      tb_error($sformatf("update rate %s is below %0.4f, the rate when one update is applied whenever one waits",
                         rate(applied, first_applied, last_applied), real'(ideal_updates) / real'(ideal_cycles)));
  endfunction

  // Print the gap runs and hold the update rate to its floor
  function void finish();
    foreach (gap_runs[index]) begin
      gap_run_t run = gap_runs[index];
      $display("GAP cycles %0d to %0d (%0d): %s, %0d updates waiting, venue_tready %04h, egress tvalid %0b tready %0b",
               run.first, run.last, run.last - run.first + 1, cause_name(run.cause), run.waiting, run.venue_ready,
               run.egress_valid, run.egress_ready);
    end
    if (gap_run_total > gap_runs.size())
      $display("GAP %0d further runs not shown", gap_run_total - gap_runs.size());
    if (work_latency >= 0) work_conservation();
    // Require late refilled releases from a venue that never held a spare token
    if (late_refill_venue >= 0 && late_refills[late_refill_venue] == 0)
      tb_error($sformatf("venue %0d never released a refilled entry after its overflow path emptied",
                         late_refill_venue));
    if (late_refill_venue >= 0 && spare_releases[late_refill_venue] != 0)
      tb_error($sformatf("venue %0d released %0d spare tokens, so it was backlogged by them",
                         late_refill_venue, spare_releases[late_refill_venue]));
    if (update_rate_ideal) ideal_rate();
    if (update_rate_min < 0.0) return;
    if (applied == 0) begin
      tb_error("an update rate floor was given but no update reached the quote table");
    end else if (real'(applied) < update_rate_min * real'(last_applied - first_applied + 1)) begin
      tb_error($sformatf("%0d updates applied in %0d cycles, below %0.4f per cycle", applied,
                         last_applied - first_applied + 1, update_rate_min));
    end
  endfunction

  function string figures();
    string text;
    string others;
    int others_max = -1;
    for (int venue = 1; venue < NUM_VENUES; venue++)
      if (venue_latency_max[venue] > others_max) others_max = venue_latency_max[venue];
    text = $sformatf("updates=%0d heartbeats=%0d beats=%0d live=%0d sweep=%0d", updates, heartbeats, beats,
                     live_beats, sweep_beats);
    text = {text, $sformatf(" ingress_rate=%s egress_rate=%s", rate(updates, first_accept, last_accept),
                            rate(beats, first_beat, last_beat))};
    text = {text, $sformatf(" update_rate=%s applied=%0d gaps=%0d gap_sweep=%0d gap_closed=%0d gap_held=%0d",
                            rate(applied, first_applied, last_applied), applied, gap_total(), gap_count[GAP_SWEEP],
                            gap_count[GAP_CLOSED], gap_count[GAP_HELD])};
    text = {text, $sformatf(" gap_idle=%0d gap_waiting=%0d", gap_count[GAP_IDLE], gap_count[GAP_WAITING])};
    if (late_refill_venue >= 0)
      text = {text, $sformatf(" late_refills=%0d spare_releases=%0d", late_refills[late_refill_venue],
                              spare_releases[late_refill_venue])};
    if (matched > 0) begin
      text = {text, $sformatf(" latency_max=%0d latency_mean=%0.2f latency_max_v0=%0d latency_max_others=%0d",
                              latency_max, real'(latency_sum) / real'(matched), venue_latency_max[0],
                              others_max)};
    end else begin
      text = {text, " latency_max=na"};
    end
    text = {text, $sformatf(" matched=%0d unmatched=%0d", matched, unmatched)};
    if (ideal_cycles > 0)
      text = {text, $sformatf(" update_rate_ideal=%0.4f", real'(ideal_updates) / real'(ideal_cycles))};
    if (work_latency >= 0)
      text = {text, $sformatf(" work_idle=%0d work_busy=%0d", work_idle, work_busy)};
    if (live_beats > 0) text = {text, $sformatf(" venue0_beat_share=%0.4f", real'(venue_live[0]) / real'(live_beats))};
    return text;
  endfunction
endclass
