// Shared ingress pool

module gz_pool #(
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES,
    parameter int POOL_DEPTH = gz_pkg::POOL_DEPTH,
    localparam int VENUE_INDEX_W = (NUM_VENUES > 1) ? $clog2(NUM_VENUES) : 1,
    localparam int POOL_INDEX_W = (POOL_DEPTH > 1) ? $clog2(POOL_DEPTH) : 1,
    localparam int POOL_COUNT_W = $clog2(POOL_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Spill registers
    input logic [NUM_VENUES-1:0] spill_valid,
    input gz_pkg::entry_t [NUM_VENUES-1:0] spill_entry,
    output logic [NUM_VENUES-1:0] spill_grant,

    // Reserved queue side
    input logic [NUM_VENUES-1:0] refill_room,
    input logic pop_valid,
    input logic [VENUE_INDEX_W-1:0] pop_venue,
    output logic [NUM_VENUES-1:0] refill_grant,
    output logic land_valid,
    output logic [VENUE_INDEX_W-1:0] land_venue,
    output gz_pkg::entry_t land_entry,

    // Entries held per venue, refills in flight included
    output logic [NUM_VENUES-1:0][POOL_COUNT_W-1:0] pool_count,
    output logic [NUM_VENUES-1:0] pool_empty
);
  import gz_pkg::entry_t;
  import gz_pkg::ENTRY_W;

  localparam int READ_LATENCY = 1;

  // Link array groups, each read through its own index copy
  localparam int LINK_GROUPS = (POOL_DEPTH >= 64) ? 4 : 1;
  localparam int GROUP_DEPTH = POOL_DEPTH / LINK_GROUPS;
  localparam int GROUP_INDEX_W = (GROUP_DEPTH > 1) ? $clog2(GROUP_DEPTH) : 1;

  // Free list
  logic [POOL_INDEX_W-1:0] free_list[POOL_DEPTH];
  logic [POOL_INDEX_W-1:0] free_tail;
  logic [POOL_COUNT_W-1:0] free_count;
  logic [POOL_COUNT_W-1:0] free_count_next;
  logic free_list_empty_next;
  logic free_pending_valid;
  logic [POOL_INDEX_W-1:0] free_pending_index;
  logic free_list_empty;
  logic free_list_single;
  logic [POOL_INDEX_W-1:0] free_first;
  logic [POOL_INDEX_W-1:0] free_second;
  logic [POOL_INDEX_W-1:0] free_second_pointer;
  logic free_pop;
  logic free_push;
  logic free_bypass;

  // Per-venue lists
  logic [POOL_INDEX_W-1:0] link[POOL_DEPTH];
  logic [NUM_VENUES-1:0][POOL_INDEX_W-1:0] list_head;
  logic [NUM_VENUES-1:0][POOL_INDEX_W-1:0] list_tail;
  logic [NUM_VENUES-1:0][POOL_COUNT_W-1:0] list_count;
  logic [NUM_VENUES-1:0][POOL_COUNT_W-1:0] list_count_next;
  logic [NUM_VENUES-1:0][POOL_COUNT_W-1:0] pool_count_next;
  logic [NUM_VENUES-1:0] pool_landing;
  logic [NUM_VENUES-1:0] listed;
  logic [NUM_VENUES-1:0] listed_next;
  logic [NUM_VENUES-1:0] single;
  logic [NUM_VENUES-1:0] single_next;

  // Spill write
  logic alloc_ready;
  logic [POOL_INDEX_W-1:0] alloc_index;
  logic spill_go;
  logic [NUM_VENUES-1:0] spill_pick;
  logic [VENUE_INDEX_W-1:0] spill_venue;
  entry_t spill_data;

  // Refill read
  localparam int POP_CASES = 2;
  logic [NUM_VENUES-1:0] kept_listed;
  logic [NUM_VENUES-1:0] spill_appended;
  logic [NUM_VENUES-1:0] above_spill;
  logic [NUM_VENUES-1:0] pop_decoded;
  logic [NUM_VENUES-1:0] refill_above_last;
  logic [POP_CASES-1:0][NUM_VENUES-1:0] case_room;
  logic [POP_CASES-1:0][NUM_VENUES-1:0] case_grant;
  logic [POP_CASES-1:0][NUM_VENUES-1:0] case_above;
  logic [POP_CASES-1:0][POOL_INDEX_W-1:0] case_index;
  logic [POP_CASES-1:0] case_go;
  logic [POP_CASES-1:0] case_spill;
  logic [POP_CASES-1:0] case_chase;
  logic [NUM_VENUES-1:0] grant_ahead;
  logic go_ahead;
  logic [POOL_INDEX_W-1:0] index_ahead;
  logic refill_go;
  logic [VENUE_INDEX_W-1:0] refill_venue;
  logic [POOL_INDEX_W-1:0] refill_index;
  logic [LINK_GROUPS-1:0][POOL_INDEX_W-1:0] link_index;
  logic link_write;
  logic [POOL_INDEX_W-1:0] link_write_index;
  logic [POOL_INDEX_W-1:0] link_read_data;
  logic link_bypass;
  logic [POOL_INDEX_W-1:0] next_head;

  // Landing pipeline
  logic [READ_LATENCY-1:0] land_pipe_valid;
  logic [READ_LATENCY-1:0][VENUE_INDEX_W-1:0] land_pipe_venue;
  logic [ENTRY_W-1:0] read_data;
  logic ram_land_next;
  logic forward_next;
  logic forward_valid;
  entry_t forward_entry;

  // Mark the bits that have a set bit below them
  // The doubling steps give every bit an OR tree of log2(NUM_VENUES) levels.
  function automatic logic [NUM_VENUES-1:0] any_below(logic [NUM_VENUES-1:0] bits);
    logic [NUM_VENUES-1:0] below;
    below = bits << 1;
    for (int span = 1; span < NUM_VENUES; span = span * 2) begin
      below = below | (below << span);
    end
    return below;
  endfunction

  // Mark the venues that would win a round-robin grant if they asked
  // The lowest request above the last grant wins, otherwise the lowest
  // request, as in the spill arbiter.
  function automatic logic [NUM_VENUES-1:0] round_robin_lead(logic [NUM_VENUES-1:0] request,
                                                             logic [NUM_VENUES-1:0] above_last);
    logic [NUM_VENUES-1:0] masked;
    logic [NUM_VENUES-1:0] masked_below;
    logic [NUM_VENUES-1:0] request_below;
    masked = request & above_last;
    masked_below = any_below(masked);
    request_below = any_below(request);
    return (above_last & ~masked_below) | (~above_last & ~request_below & {NUM_VENUES{masked == '0}});
  endfunction

  // Step a count up or down by one
  // The step arrives late, so it only selects among neighbours of the
  // registered count.
  function automatic logic [POOL_COUNT_W-1:0] stepped(logic [POOL_COUNT_W-1:0] count, logic up,
                                                      logic down);
    if (up && !down) begin
      return count + 1'b1;
    end
    if (down && !up) begin
      return count - 1'b1;
    end
    return count;
  endfunction

  // Compare a count after one step with a constant
  // The step arrives late, so it only selects among compares of the
  // registered count.
  function automatic logic stepped_equals(logic [POOL_COUNT_W-1:0] count, logic up, logic down,
                                          logic [POOL_COUNT_W-1:0] target);
    if (up && !down) begin
      return count == target - 1'b1;
    end
    if (down && !up) begin
      return count == target + 1'b1;
    end
    return count == target;
  endfunction

  // Check the depth is a power of two
  if ((POOL_DEPTH & (POOL_DEPTH - 1)) != 0) begin : g_depth_check
    $error("POOL_DEPTH must be a power of two");
  end

  // Check the read latency that the forwarded landing assumes
  if (READ_LATENCY != 1) begin : g_latency_check
    $error("the forwarded landing needs a data RAM read latency of one cycle");
  end

  // Pick the entry for a spill write
  // The empty flag is registered beside free_count, and the head word of the
  // free list is kept in a register, because alloc_index fans out to every
  // word of the link array. alloc_ready, which gates every spill request, is
  // registered too and always equals !free_list_empty || free_pending_valid.
  // An entry freed by a refill reaches the free list one cycle after its
  // data read, so a spill handed that entry never writes the word being read.
  assign alloc_index = free_list_empty ? free_pending_index : free_first;

  // Grant one spill write
  gz_ingress_arbiter #(
      .WIDTH(NUM_VENUES)
  ) u_spill_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(spill_valid),
      .ready(alloc_ready),
      .pick(spill_pick),
      .pick_index(spill_venue),
      .grant(spill_grant),
      .grant_valid(spill_go)
  );

  // Read the spill data by the pick, which is one gate ahead of the grant
  // and is only written on a grant.
  assign spill_data = spill_entry[spill_venue];

  // Grant the next cycle's refill read
  // The refill is granted one cycle ahead from the next list counts and room,
  // and the grant and read index are registered. The pointer chase through
  // the link array then starts from a flop instead of the arbiter.
  // The grant is worked out for both outcomes of this cycle's pop, and
  // pop_valid, which arrives late from the grant stage, only picks one.
  assign grant_ahead = case_grant[pop_valid];
  assign go_ahead = case_go[pop_valid];
  assign index_ahead = case_chase[pop_valid] ? link_read_data : case_index[pop_valid];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_grant <= '0;
      refill_go <= 1'b0;
    end else begin
      refill_grant <= grant_ahead;
      refill_go <= go_ahead;
    end
  end

  // Remember which venues sit above the refill grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_above_last <= '0;
    end else if (go_ahead) begin
      refill_above_last <= case_above[pop_valid];
    end
  end

  // Encode the refill venue from the registered grant
  always_comb begin
    refill_venue = '0;
    for (int v = 0; v < NUM_VENUES; v++) begin
      refill_venue |= refill_grant[v] ? VENUE_INDEX_W'(v) : '0;
    end
  end

  always_ff @(posedge clk) begin
    refill_index <= index_ahead;
    for (int group = 0; group < LINK_GROUPS; group++) begin
      link_index[group] <= index_ahead;
    end
  end

  // Read the link word through one index copy per group
  // The chase from refill_index back to itself must close in one cycle, so no
  // index register drives the select of every link word. Synthesis is told to
  // keep the copies apart.
  if (LINK_GROUPS > 1) begin : g_link_groups
    logic [LINK_GROUPS-1:0][POOL_INDEX_W-1:0] group_link;

    for (genvar group = 0; group < LINK_GROUPS; group++) begin : g_group
      assign group_link[group] = link[group*GROUP_DEPTH+int'(link_index[group][GROUP_INDEX_W-1:0])];
    end

    assign link_read_data = group_link[refill_index[POOL_INDEX_W-1:GROUP_INDEX_W]];
  end else begin : g_link_single
    assign link_read_data = link[link_index[0]];
  end

  // Chase the link of the refilled entry
  // A one-entry list appended in the same cycle takes its new head from the
  // spill write, because the link word is written at the end of this cycle.
  assign link_write  = |(spill_grant & listed);
  assign link_bypass = |(spill_grant & refill_grant & single);
  assign next_head   = link_bypass ? alloc_index : link_read_data;

  // Select the appended tail by the one-hot pick
  // The encoded spill venue also selects the spill data, 192 loads that
  // would otherwise sit between the arbiter and the link word decode. The
  // index only counts with link_write, which takes the grant.
  always_comb begin
    link_write_index = '0;
    for (int v = 0; v < NUM_VENUES; v++) begin
      link_write_index |= spill_pick[v] ? list_tail[v] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (link_write) begin
      link[link_write_index] <= alloc_index;
    end
  end

  // Update list heads and tails
  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      if (refill_grant[v]) begin
        list_head[v] <= next_head;
      end else if (spill_grant[v] && !listed[v]) begin
        list_head[v] <= alloc_index;
      end
      if (spill_grant[v]) begin
        list_tail[v] <= alloc_index;
      end
    end
  end

  // Count listed and held entries
  // The listed and single flags mirror list_count so that the refill request
  // and the link bypass need no count compare after the arbiters. The empty
  // flags mirror pool_count, so the lanes' spill requests start from flops.
  // kept_listed is registered too and always equals
  // listed & ~(refill_grant & single), the lists that stay listed whatever
  // this cycle's spill, because the refill pick starts from it.
  always_comb begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      list_count_next[v] = stepped(list_count[v], spill_grant[v], refill_grant[v]);
      pool_landing[v] = land_valid && (land_venue == VENUE_INDEX_W'(v));
      pool_count_next[v] = stepped(pool_count[v], spill_grant[v], pool_landing[v]);
    end
  end

  assign listed_next = spill_grant | (listed & ~(refill_grant & single));

  always_comb begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      single_next[v] =
          stepped_equals(list_count[v], spill_grant[v], refill_grant[v], POOL_COUNT_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_count <= '0;
      listed <= '0;
      single <= '0;
      kept_listed <= '0;
      pool_count <= '0;
      pool_empty <= '1;
    end else begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        list_count[v] <= list_count_next[v];
        listed[v] <= listed_next[v];
        single[v] <= single_next[v];
        kept_listed[v] <= listed_next[v] && !(grant_ahead[v] && single_next[v]);
        pool_count[v] <= pool_count_next[v];
        pool_empty[v] <= stepped_equals(pool_count[v], spill_grant[v], pool_landing[v], '0);
      end
    end
  end

  // Pick the refill for both outcomes of the pop
  // A pop frees a reserved slot for a refill granted in the same cycle, and
  // the reserved count before the pop never exceeds RESERVED_DEPTH, so the
  // pop only adds room. A venue whose list holds nothing but this cycle's
  // spill write joins each case last, because its spill grant comes from the
  // other arbiter. It wins where one arbiter over every request would grant
  // it.
  assign spill_appended = spill_pick & ~kept_listed & {NUM_VENUES{alloc_ready}};
  assign above_spill = any_below(spill_pick);

  always_comb begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      pop_decoded[v] = (pop_venue == VENUE_INDEX_W'(v));
    end
  end

  assign case_room[0] = refill_room;
  assign case_room[1] = refill_room | pop_decoded;

  for (genvar pop_case = 0; pop_case < POP_CASES; pop_case++) begin : g_pop_case
    logic [  NUM_VENUES-1:0] request;
    logic [  NUM_VENUES-1:0] lead;
    logic [  NUM_VENUES-1:0] listed_grant;
    logic [  NUM_VENUES-1:0] appended;
    logic [POOL_INDEX_W-1:0] head_index;

    assign request = kept_listed & case_room[pop_case];
    assign lead = round_robin_lead(request, refill_above_last);
    assign listed_grant = request & lead;
    assign appended = spill_appended & case_room[pop_case];

    // Let the appended venue win where it leads
    assign case_spill[pop_case] = (appended & lead) != '0;
    assign case_go[pop_case] = (request != '0) || (appended != '0);
    assign case_grant[pop_case] = case_spill[pop_case] ? spill_pick : listed_grant;
    assign case_above[pop_case] = case_spill[pop_case] ? above_spill : any_below(listed_grant);

    // Select the next head of the granted list
    // The venue being refilled takes the link word that follows its head.
    always_comb begin
      head_index = '0;
      for (int v = 0; v < NUM_VENUES; v++) begin
        head_index |= listed_grant[v] ? list_head[v] : '0;
      end
    end

    assign case_chase[pop_case] = !case_spill[pop_case] && ((listed_grant & refill_grant) != '0);
    assign case_index[pop_case] = case_spill[pop_case] ? alloc_index : head_index;
  end

  // Recycle refilled entries
  assign free_pop = spill_go && !free_list_empty;
  assign free_bypass = spill_go && free_list_empty;
  assign free_push = free_pending_valid && !free_bypass;
  assign free_count_next = stepped(free_count, free_push, free_pop);
  assign free_list_empty_next = stepped_equals(free_count, free_push, free_pop, '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_pending_valid <= 1'b0;
    end else begin
      free_pending_valid <= refill_go;
    end
  end

  always_ff @(posedge clk) begin
    if (refill_go) begin
      free_pending_index <= refill_index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < POOL_DEPTH; i++) begin
        free_list[i] <= POOL_INDEX_W'(i);
      end
      free_tail <= '0;
      free_count <= POOL_COUNT_W'(POOL_DEPTH);
      free_list_empty <= 1'b0;
      free_list_single <= POOL_DEPTH == 1;
      alloc_ready <= 1'b1;
    end else begin
      if (free_push) begin
        free_list[free_tail] <= free_pending_index;
        free_tail <= free_tail + 1'b1;
      end
      free_count <= free_count_next;
      free_list_empty <= free_list_empty_next;
      free_list_single <= stepped_equals(free_count, free_push, free_pop, POOL_COUNT_W'(1));
      alloc_ready <= !free_list_empty_next || refill_go;
    end
  end

  // Prefetch the free list head
  // The word behind the head is read from a registered pointer, so a pop
  // only selects it. A push into an empty list, or into a one-entry list that
  // is popped in the same cycle, writes the new head itself.
  assign free_second = free_list[free_second_pointer];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_first <= '0;
      free_second_pointer <= POOL_INDEX_W'(1);
    end else begin
      if (free_pop) begin
        free_second_pointer <= free_second_pointer + 1'b1;
      end
      if (free_pop && free_push && free_list_single) begin
        free_first <= free_pending_index;
      end else if (free_pop) begin
        free_first <= free_second;
      end else if (free_push && free_list_empty) begin
        free_first <= free_pending_index;
      end
    end
  end

  // Pool data
  gz_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(POOL_DEPTH),
      .READ_LATENCY(READ_LATENCY)
  ) u_data (
      .clk(clk),
      .write_enable(spill_go),
      .write_address(alloc_index),
      .write_data(spill_data),
      .read_enable(refill_go),
      .read_address(refill_index),
      .read_data(read_data)
  );

  // Forward a refill of the entry spilled in the cycle before
  // Such a refill lands in its own cycle from a copy of the spill data, one
  // cycle ahead of the RAM, but only when no RAM read lands then, so the one
  // landing port is never asked for twice. It shortens the overflow path of a
  // venue that lives in the pool at each of its arrival gaps.
  assign ram_land_next = refill_go && !forward_valid;
  assign forward_next  = !ram_land_next && case_spill[pop_valid];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_valid <= 1'b0;
    end else begin
      forward_valid <= forward_next;
    end
  end

  always_ff @(posedge clk) begin
    if (spill_go) begin
      forward_entry <= spill_data;
    end
  end

  // Track refills until their data arrives
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_pipe_valid <= '0;
    end else begin
      land_pipe_valid[0] <= ram_land_next;
      for (int stage = 1; stage < READ_LATENCY; stage++) begin
        land_pipe_valid[stage] <= land_pipe_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    land_pipe_venue[0] <= refill_venue;
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      land_pipe_venue[stage] <= land_pipe_venue[stage-1];
    end
  end

  assign land_valid = land_pipe_valid[READ_LATENCY-1] || forward_valid;
  assign land_venue = forward_valid ? refill_venue : land_pipe_venue[READ_LATENCY-1];
  assign land_entry = forward_valid ? forward_entry : entry_t'(read_data);

endmodule
