// Shared pool proof harness

module gz_pool_formal #(
    parameter int NUM_VENUES = 4,
    parameter int POOL_DEPTH = 8,
    localparam int VENUE_INDEX_W = (NUM_VENUES > 1) ? $clog2(NUM_VENUES) : 1,
    localparam int POOL_INDEX_W = (POOL_DEPTH > 1) ? $clog2(POOL_DEPTH) : 1,
    localparam int POOL_COUNT_W = $clog2(POOL_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_VENUES-1:0] spill_valid,
    input logic [NUM_VENUES-1:0] refill_room,
    input logic pop_valid,
    input logic [VENUE_INDEX_W-1:0] pop_venue
);

  import gz_pkg::entry_t;

  // Places an entry can be in, besides the venue lists 0 to NUM_VENUES - 1
  localparam int OWNER_W = $clog2(NUM_VENUES + 2);
  localparam logic [OWNER_W-1:0] FREE = OWNER_W'(NUM_VENUES);
  localparam logic [OWNER_W-1:0] PENDING = OWNER_W'(NUM_VENUES + 1);

  // Spill tag of venue and per-venue count
  localparam int TAG_COUNT_W = POOL_INDEX_W + 1;
  localparam int TAG_W = VENUE_INDEX_W + TAG_COUNT_W;
  localparam int WAIT_W = VENUE_INDEX_W + 2;

  typedef logic [TAG_COUNT_W-1:0] tag_count_t;

  entry_t [NUM_VENUES-1:0] spill_entry;
  logic [NUM_VENUES-1:0] spill_grant;
  logic [NUM_VENUES-1:0] refill_grant;
  logic land_valid;
  logic [VENUE_INDEX_W-1:0] land_venue;
  entry_t land_entry;
  logic [NUM_VENUES-1:0][POOL_COUNT_W-1:0] pool_count;
  logic [NUM_VENUES-1:0] pool_empty;

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Tag every spill with its venue and count
  // The pool never looks at entry data, so every other field is left zero.
  tag_count_t [NUM_VENUES-1:0] spilled;
  tag_count_t [NUM_VENUES-1:0] landed;
  logic [NUM_VENUES-1:0] landing;
  logic [NUM_VENUES-1:0] ram_landing;

  // A forwarded refill lands while its entry is still its list's head, so
  // only a landing from the RAM is counted apart from the list
  always_comb begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      spill_entry[v] = '0;
      spill_entry[v].symbol[TAG_W-1:0] = {spilled[v], VENUE_INDEX_W'(v)};
      landing[v] = land_valid && (land_venue == VENUE_INDEX_W'(v));
      ram_landing[v] = dut.land_pipe_valid[0] && (dut.land_pipe_venue[0] == VENUE_INDEX_W'(v));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spilled <= '0;
      landed  <= '0;
    end else begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        if (spill_grant[v]) spilled[v] <= spilled[v] + 1'b1;
        if (landing[v]) landed[v] <= landed[v] + 1'b1;
      end
    end
  end

  gz_pool #(
      .NUM_VENUES(NUM_VENUES),
      .POOL_DEPTH(POOL_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .spill_valid(spill_valid),
      .spill_entry(spill_entry),
      .spill_grant(spill_grant),
      .refill_room(refill_room),
      .pop_valid(pop_valid),
      .pop_venue(pop_venue),
      .refill_grant(refill_grant),
      .land_valid(land_valid),
      .land_venue(land_venue),
      .land_entry(land_entry),
      .pool_count(pool_count),
      .pool_empty(pool_empty)
  );

  // Name the free list head
  logic [POOL_INDEX_W-1:0] free_head;
  logic [NUM_VENUES-1:0] refilling;

  assign free_head = dut.free_second_pointer - 1'b1;

  always_comb begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      refilling[v] = dut.refill_go && (dut.refill_venue == VENUE_INDEX_W'(v));
    end
  end

  // Track each entry's place and rank, and each venue list in order
  // The two maps are checked against each other and against the pool's own
  // lists, which makes entries and occupied places a bijection.
  logic [OWNER_W-1:0] owner[POOL_DEPTH];
  logic [POOL_INDEX_W-1:0] rank[POOL_DEPTH];
  logic [POOL_INDEX_W-1:0] queue[NUM_VENUES][POOL_DEPTH];
  logic [POOL_COUNT_W-1:0] spill_rank;
  logic [POOL_COUNT_W-1:0] push_rank;

  assign spill_rank = dut.list_count[dut.spill_venue] - POOL_COUNT_W'(refilling[dut.spill_venue]);
  assign push_rank = dut.free_count - POOL_COUNT_W'(dut.free_pop);

  always_ff @(posedge clk) begin
    for (int i = 0; i < POOL_DEPTH; i++) begin
      if (!rst_n) begin
        owner[i] <= FREE;
        rank[i]  <= POOL_INDEX_W'(i);
      end else if (dut.spill_go && (dut.alloc_index == POOL_INDEX_W'(i))) begin
        owner[i] <= OWNER_W'(dut.spill_venue);
        rank[i]  <= POOL_INDEX_W'(spill_rank);
      end else if (dut.refill_go && (dut.refill_index == POOL_INDEX_W'(i))) begin
        owner[i] <= PENDING;
        rank[i]  <= '0;
      end else if (dut.free_push && (dut.free_pending_index == POOL_INDEX_W'(i))) begin
        owner[i] <= FREE;
        rank[i]  <= POOL_INDEX_W'(push_rank);
      end else if ((owner[i] == FREE) && dut.free_pop) begin
        rank[i] <= rank[i] - 1'b1;
      end else if (dut.refill_go && (owner[i] == OWNER_W'(dut.refill_venue))) begin
        rank[i] <= rank[i] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      for (int k = 0; k < POOL_DEPTH; k++) begin
        if (refilling[v] && (k + 1 < POOL_DEPTH)) begin
          queue[v][k] <= queue[v][k+1];
        end
        if (dut.spill_grant[v] && (spill_rank == POOL_COUNT_W'(k))) begin
          queue[v][k] <= dut.alloc_index;
        end
      end
    end
  end

  // Every entry is in exactly one place
  // A refill in flight is still the head of its venue list in the cycle of
  // its read, and is in the pending register in the next.
  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < POOL_DEPTH; i++) begin
        assert (owner[i] <= PENDING);
        if (owner[i] == FREE) begin
          assert (POOL_COUNT_W'(rank[i]) < dut.free_count);
          assert (dut.free_list[POOL_INDEX_W'(free_head + rank[i])] == POOL_INDEX_W'(i));
        end
        if (owner[i] == PENDING) begin
          assert (dut.free_pending_valid);
          assert (dut.free_pending_index == POOL_INDEX_W'(i));
        end
        for (int v = 0; v < NUM_VENUES; v++) begin
          if (owner[i] == OWNER_W'(v)) begin
            assert (POOL_COUNT_W'(rank[i]) < dut.list_count[v]);
            assert (queue[v][rank[i]] == POOL_INDEX_W'(i));
          end
        end
      end
      for (int k = 0; k < POOL_DEPTH; k++) begin
        logic [POOL_INDEX_W-1:0] free_entry;
        free_entry = dut.free_list[POOL_INDEX_W'(free_head + k)];
        if (POOL_COUNT_W'(k) < dut.free_count) begin
          assert (owner[free_entry] == FREE);
          assert (rank[free_entry] == POOL_INDEX_W'(k));
        end
        for (int v = 0; v < NUM_VENUES; v++) begin
          if (POOL_COUNT_W'(k) < dut.list_count[v]) begin
            assert (owner[queue[v][k]] == OWNER_W'(v));
            assert (rank[queue[v][k]] == POOL_INDEX_W'(k));
          end
          if (POOL_COUNT_W'(k + 1) < dut.list_count[v]) begin
            assert (dut.link[queue[v][k]] == queue[v][k+1]);
          end
        end
      end
      if (dut.free_pending_valid) begin
        assert (owner[dut.free_pending_index] == PENDING);
      end
    end
  end

  // Keep counts, flags and list ends consistent
  // The count sum is asserted outright, because deriving it from the maps
  // above takes a pigeonhole argument that the solver does not finish.
  logic [POOL_COUNT_W+VENUE_INDEX_W:0] counted;

  always_comb begin
    counted = $bits(counted)'(dut.free_count) + $bits(counted)'(dut.free_pending_valid);
    for (int v = 0; v < NUM_VENUES; v++) begin
      counted += $bits(counted)'(dut.list_count[v]);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (counted == $bits(counted)'(POOL_DEPTH));
      assert (dut.free_count <= POOL_COUNT_W'(POOL_DEPTH));
      assert (dut.free_tail == POOL_INDEX_W'(free_head + dut.free_count));
      assert (dut.free_list_empty == (dut.free_count == '0));
      assert (dut.free_list_single == (dut.free_count == POOL_COUNT_W'(1)));
      assert (dut.alloc_ready == (!dut.free_list_empty || dut.free_pending_valid));
      if (!dut.free_list_empty) assert (dut.free_first == dut.free_list[free_head]);
      assert (land_valid == (dut.land_pipe_valid[0] || dut.forward_valid));
      assert (!(dut.land_pipe_valid[0] && dut.forward_valid));
      if (dut.land_pipe_valid[0]) assert (dut.free_pending_valid);
      if (dut.forward_valid) assert (dut.refill_go);
      assert (dut.refill_grant == (dut.refill_go ? NUM_VENUES'(1) << dut.refill_venue : '0));
      if (dut.refill_go) begin
        assert (dut.listed[dut.refill_venue]);
        assert (dut.refill_index == dut.list_head[dut.refill_venue]);
      end
      for (int v = 0; v < NUM_VENUES; v++) begin
        assert (dut.list_count[v] <= POOL_COUNT_W'(POOL_DEPTH));
        assert (dut.listed[v] == (dut.list_count[v] != '0));
        assert (dut.single[v] == (dut.list_count[v] == POOL_COUNT_W'(1)));
        assert (dut.kept_listed[v] == (dut.listed[v] && !(refill_grant[v] && dut.single[v])));
        assert (pool_count[v] == dut.list_count[v] + POOL_COUNT_W'(ram_landing[v]));
        assert (pool_empty[v] == (pool_count[v] == '0));
        if (dut.listed[v]) begin
          assert (dut.list_head[v] == queue[v][0]);
          assert (dut.list_tail[v] == queue[v][POOL_INDEX_W'(dut.list_count[v] - 1'b1)]);
        end
      end
    end
  end

  // Keep each listed entry's tag at its place in the venue's order
  logic [TAG_W-1:0] stored_tag[POOL_DEPTH];
  logic [TAG_W-1:0] read_tag;

  always_comb begin
    for (int i = 0; i < POOL_DEPTH; i++) begin
      stored_tag[i] = dut.u_data.g_flops.memory[i][TAG_W-1:0];
    end
    read_tag = dut.u_data.first_stage[TAG_W-1:0];
  end

  always_comb begin
    if (rst_n) begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        assert (spilled[v] == landed[v] + tag_count_t'(ram_landing[v]) + tag_count_t'(dut.list_count[v]));
        for (int k = 0; k < POOL_DEPTH; k++) begin
          if (POOL_COUNT_W'(k) < dut.list_count[v]) begin
            assert (stored_tag[queue[v][k]]
                == {landed[v] + tag_count_t'(ram_landing[v]) + tag_count_t'(k), VENUE_INDEX_W'(v)});
          end
        end
      end
      if (dut.land_pipe_valid[0]) assert (read_tag == {landed[land_venue], land_venue});
      if (dut.forward_valid) assert (dut.forward_entry.symbol[TAG_W-1:0] == stored_tag[dut.refill_index]);
    end
  end

  // Each venue's entries land in spill order, none lost or repeated
  always_comb begin
    if (rst_n && land_valid) begin
      assert (land_entry.symbol[TAG_W-1:0] == {landed[land_venue], land_venue});
    end
  end

  // A refill read never meets a write to its word
  always_comb begin
    if (rst_n) begin
      assert (!(dut.spill_go && dut.refill_go && (dut.alloc_index == dut.refill_index)));
      assert (!(dut.link_write && dut.refill_go && (dut.link_write_index == dut.refill_index))
          || dut.link_bypass);
      assert (!(dut.free_push && (dut.free_tail == free_head) && !dut.free_list_empty));
    end
  end

  // Grant refills as one round-robin arbiter over every request would
  // The pool works the grant out for both outcomes of the pop and adds the
  // venue whose list holds only this cycle's spill last. The reference below
  // takes the whole request at once and searches it from the venue after the
  // last grant, and the read index follows the list heads as the pool defines
  // them.
  logic [NUM_VENUES-1:0] refill_above_last;
  logic [NUM_VENUES-1:0] popped;
  logic [NUM_VENUES-1:0] refill_request;
  logic [NUM_VENUES-1:0] refill_pick;
  logic [VENUE_INDEX_W-1:0] refill_pick_venue;
  logic [WAIT_W-1:0] refill_last;
  logic [POOL_INDEX_W-1:0] refill_pick_index;
  logic refill_pick_forwarded;

  assign refill_above_last = dut.refill_above_last;

  always_comb begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      popped[v] = pop_valid && (pop_venue == VENUE_INDEX_W'(v));
    end
    refill_request = dut.listed_next & (refill_room | popped);
    refill_last = WAIT_W'(NUM_VENUES - 1);
    for (int v = 0; v < NUM_VENUES; v++) begin
      refill_last -= WAIT_W'(refill_above_last[v]);
    end
    refill_pick = '0;
    refill_pick_venue = '0;
    for (int step = NUM_VENUES; step > 0; step--) begin
      int venue;
      venue = (int'(refill_last) + step) % NUM_VENUES;
      if (refill_request[venue]) begin
        refill_pick = NUM_VENUES'(1) << venue;
        refill_pick_venue = VENUE_INDEX_W'(venue);
      end
    end
    refill_pick_index = dut.list_head[refill_pick_venue];
    refill_pick_forwarded = 1'b0;
    if ((refill_pick & refill_grant) != '0) begin
      refill_pick_index = dut.next_head;
      refill_pick_forwarded = (refill_pick & spill_grant & dut.single) != '0;
    end else if ((refill_pick & spill_grant & ~dut.listed) != '0) begin
      refill_pick_index = dut.alloc_index;
      refill_pick_forwarded = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!refill_above_last[0]);
      for (int v = 1; v < NUM_VENUES; v++) begin
        if (refill_above_last[v-1]) assert (refill_above_last[v]);
      end
      assert (dut.go_ahead == (refill_request != '0));
      assert (dut.grant_ahead == refill_pick);
      if (refill_request != '0) begin
        assert (dut.index_ahead == refill_pick_index);
        assert (dut.forward_next == (refill_pick_forwarded && !dut.ram_land_next));
      end
    end
  end

  // Count cycles a spill waits while an entry is free
  logic [NUM_VENUES-1:0][WAIT_W-1:0] spill_wait;

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      if (!rst_n || !spill_valid[v] || spill_grant[v]) begin
        spill_wait[v] <= '0;
      end else if (dut.alloc_ready) begin
        spill_wait[v] <= spill_wait[v] + 1'b1;
      end
    end
  end

  // Find each venue's round-robin distance from the last spill grant
  // The arbiter masks the venues above its last grant, so that mask is a run
  // of ones from the top, and each grant while a venue waits moves the last
  // grant closer to it.
  logic [NUM_VENUES-1:0] above_last;
  logic [WAIT_W-1:0] last_grant;
  logic [NUM_VENUES-1:0][WAIT_W-1:0] grant_distance;

  assign above_last = dut.u_spill_arbiter.above_last;

  always_comb begin
    last_grant = WAIT_W'(NUM_VENUES - 1);
    for (int v = 0; v < NUM_VENUES; v++) begin
      last_grant -= WAIT_W'(above_last[v]);
    end
    for (int v = 0; v < NUM_VENUES; v++) begin
      grant_distance[v] = above_last[v] ? WAIT_W'(v) - last_grant
          : WAIT_W'(v) + WAIT_W'(NUM_VENUES) - last_grant;
    end
  end

  // A spill waits fewer than NUM_VENUES cycles while an entry is free
  always_comb begin
    if (rst_n) begin
      assert (!above_last[0]);
      for (int v = 1; v < NUM_VENUES; v++) begin
        if (above_last[v-1]) assert (above_last[v]);
      end
      for (int v = 0; v < NUM_VENUES; v++) begin
        if (spill_wait[v] != '0) begin
          assert (spill_wait[v] + grant_distance[v] <= WAIT_W'(NUM_VENUES));
        end
        assert (spill_wait[v] < WAIT_W'(NUM_VENUES));
      end
    end
  end

  // Reach a full venue list, a refill meeting a spill on a one-entry list,
  // a spill that takes the pending entry, a full pool draining, a pop that
  // changes the refill grant and a spill write refilled on a pop's room
  logic drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained <= 1'b0;
    end else if (dut.free_count == '0) begin
      drained <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (dut.list_count[0] == POOL_COUNT_W'(POOL_DEPTH));
      cover (dut.link_bypass);
      cover (dut.free_bypass);
      cover (dut.free_pop && dut.free_push && dut.free_list_single);
      cover (dut.forward_valid && (dut.list_count[dut.refill_venue] == POOL_COUNT_W'(1)));
      cover (drained && (dut.free_count == POOL_COUNT_W'(POOL_DEPTH)));
      cover (pop_valid && dut.go_ahead && (dut.case_grant[1] != dut.case_grant[0]));
      cover (pop_valid && dut.case_spill[1] && !dut.case_spill[0]);
    end
  end

endmodule
