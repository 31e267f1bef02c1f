// Latency and throughput measurement

class gz_perf_monitor;
  typedef struct {
    int cycle;
    int unsigned symbol;
    longint unsigned stamp;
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

  function new();
    for (int venue = 0; venue < NUM_VENUES; venue++) venue_latency_max[venue] = -1;
  endfunction

  // Figures restart with each segment of traffic
  function void restart();
    for (int venue = 0; venue < NUM_VENUES; venue++) arrivals[venue].delete();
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
    arrivals[venue].push_back(arrival);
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
    if (flags[FLAG_SWEEP]) sweep_beats++;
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
    end
    for (int count = 0; count <= found; count++) void'(arrivals[venue].pop_front());
  endfunction

  function string rate(longint count, int first, int last);
    if (first < 0 || last < first) return "na";
    return $sformatf("%0.4f", real'(count) / real'(last - first + 1));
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
    if (matched > 0) begin
      text = {text, $sformatf(" latency_max=%0d latency_mean=%0.2f latency_max_v0=%0d latency_max_others=%0d",
                              latency_max, real'(latency_sum) / real'(matched), venue_latency_max[0],
                              others_max)};
    end else begin
      text = {text, " latency_max=na"};
    end
    text = {text, $sformatf(" matched=%0d unmatched=%0d", matched, unmatched)};
    if (live_beats > 0) text = {text, $sformatf(" venue0_beat_share=%0.4f", real'(venue_live[0]) / real'(live_beats))};
    return text;
  endfunction
endclass
