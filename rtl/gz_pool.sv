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
    output logic [NUM_VENUES-1:0] refill_grant,
    output logic land_valid,
    output logic [VENUE_INDEX_W-1:0] land_venue,
    output gz_pkg::entry_t land_entry,

    // Entries held per venue, refills in flight included
    output logic [NUM_VENUES-1:0][POOL_COUNT_W-1:0] pool_count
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
  logic [NUM_VENUES-1:0] listed;
  logic [NUM_VENUES-1:0] listed_next;
  logic [NUM_VENUES-1:0] single;

  // Spill write
  logic alloc_ready;
  logic [POOL_INDEX_W-1:0] alloc_index;
  logic spill_go;
  logic [VENUE_INDEX_W-1:0] spill_venue;
  entry_t spill_data;

  // Refill read
  logic [NUM_VENUES-1:0] refill_request;
  logic [NUM_VENUES-1:0] grant_ahead;
  logic [VENUE_INDEX_W-1:0] venue_ahead;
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
  // word of the link array.
  // An entry freed by a refill reaches the free list one cycle after its
  // data read, so a spill handed that entry never writes the word being read.
  assign alloc_ready = !free_list_empty || free_pending_valid;
  assign alloc_index = free_list_empty ? free_pending_index : free_first;

  // Grant one spill write
  gz_ingress_arbiter #(
      .WIDTH(NUM_VENUES)
  ) u_spill_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(spill_valid & {NUM_VENUES{alloc_ready}}),
      .grant(spill_grant),
      .grant_index(spill_venue),
      .grant_valid(spill_go)
  );

  assign spill_data = spill_entry[spill_venue];

  // Grant the next cycle's refill read
  // The refill is granted one cycle ahead from the next list counts and room,
  // and the grant and read index are registered. The pointer chase through
  // the link array then starts from a flop instead of the arbiter.
  assign refill_request = listed_next & refill_room;

  gz_ingress_arbiter #(
      .WIDTH(NUM_VENUES)
  ) u_refill_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(refill_request),
      .grant(grant_ahead),
      .grant_index(venue_ahead),
      .grant_valid(go_ahead)
  );

  // Select the next head of the granted list
  always_comb begin
    index_ahead = '0;
    for (int v = 0; v < NUM_VENUES; v++) begin
      index_ahead |= grant_ahead[v] ? list_head[v] : '0;
    end
    if ((grant_ahead & refill_grant) != '0) begin
      index_ahead = next_head;
    end else if ((grant_ahead & spill_grant & ~listed) != '0) begin
      index_ahead = alloc_index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_grant <= '0;
      refill_go <= 1'b0;
    end else begin
      refill_grant <= grant_ahead;
      refill_go <= go_ahead;
    end
  end

  always_ff @(posedge clk) begin
    refill_venue <= venue_ahead;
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
  assign link_write = |(spill_grant & listed);
  assign link_write_index = list_tail[spill_venue];
  assign link_bypass = |(spill_grant & refill_grant & single);
  assign next_head = link_bypass ? alloc_index : link_read_data;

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
  // and the link bypass need no count compare after the arbiters.
  always_comb begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      list_count_next[v] = list_count[v] + POOL_COUNT_W'(spill_grant[v])
          - POOL_COUNT_W'(refill_grant[v]);
    end
  end

  assign listed_next = spill_grant | (listed & ~(refill_grant & single));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_count <= '0;
      listed <= '0;
      single <= '0;
      pool_count <= '0;
    end else begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        list_count[v] <= list_count_next[v];
        listed[v] <= listed_next[v];
        single[v] <= (list_count_next[v] == POOL_COUNT_W'(1));
        pool_count[v] <= pool_count[v] + POOL_COUNT_W'(spill_grant[v])
            - POOL_COUNT_W'(land_valid && (land_venue == VENUE_INDEX_W'(v)));
      end
    end
  end

  // Recycle refilled entries
  assign free_pop = spill_go && !free_list_empty;
  assign free_bypass = spill_go && free_list_empty;
  assign free_push = free_pending_valid && !free_bypass;
  assign free_count_next = free_count + POOL_COUNT_W'(free_push) - POOL_COUNT_W'(free_pop);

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
    end else begin
      if (free_push) begin
        free_list[free_tail] <= free_pending_index;
        free_tail <= free_tail + 1'b1;
      end
      free_count <= free_count_next;
      free_list_empty <= (free_count_next == '0);
      free_list_single <= (free_count_next == POOL_COUNT_W'(1));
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
  assign forward_next = go_ahead && !ram_land_next
      && ((grant_ahead & spill_grant & (~listed | (refill_grant & single))) != '0);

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
