// Venue ingress checker

module gz_ingress_chk #(
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES,
    parameter int RESERVED_DEPTH = gz_pkg::RESERVED_DEPTH,
    parameter int POOL_DEPTH = gz_pkg::POOL_DEPTH,
    localparam int VENUE_INDEX_W = (NUM_VENUES > 1) ? $clog2(NUM_VENUES) : 1,
    localparam int SLOT_W = (RESERVED_DEPTH > 1) ? $clog2(RESERVED_DEPTH) : 1,
    localparam int POOL_INDEX_W = (POOL_DEPTH > 1) ? $clog2(POOL_DEPTH) : 1,
    localparam int POOL_COUNT_W = $clog2(POOL_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic init_done,
    input logic [NUM_VENUES-1:0] venue_tready,
    input logic [NUM_VENUES-1:0][gz_pkg::POOL_LIMIT_W-1:0] pool_limit,

    // Sequencer side
    input logic [NUM_VENUES-1:0] unreleased,
    input logic [NUM_VENUES-1:0][gz_pkg::RELEASE_COUNT_W-1:0] release_count,
    input logic [NUM_VENUES-1:0] backlogged,
    input logic [NUM_VENUES-1:0] release_take,
    input logic pop_valid,
    input logic [VENUE_INDEX_W-1:0] pop_venue,
    input logic head_valid,
    input logic [VENUE_INDEX_W-1:0] head_venue,
    input gz_pkg::stamp_t head_stamp,

    // Placement
    input logic [NUM_VENUES-1:0] write_valid,
    input logic [NUM_VENUES-1:0] room,
    input logic [NUM_VENUES-1:0] refill_room,
    input logic [NUM_VENUES-1:0] spill_valid,
    input logic [NUM_VENUES-1:0] spill_grant,
    input logic [NUM_VENUES-1:0] spill_move,
    input logic alloc_ready,
    input logic [NUM_VENUES-1:0][POOL_COUNT_W-1:0] pool_count,
    input logic [NUM_VENUES-1:0] pool_empty,
    input logic [NUM_VENUES-1:0] refill_grant,
    input logic land_valid,
    input logic [VENUE_INDEX_W-1:0] land_venue,
    input logic land_forwarded,

    // Pool internals
    input logic ram_write,
    input logic [POOL_INDEX_W-1:0] ram_write_index,
    input logic ram_read,
    input logic [POOL_INDEX_W-1:0] ram_read_index,
    input logic link_write,
    input logic [POOL_INDEX_W-1:0] link_write_index,
    input logic [POOL_INDEX_W-1:0] link_read_index,
    input logic link_bypass,
    input logic free_push,
    input logic free_pop,
    input logic [POOL_INDEX_W-1:0] free_head,
    input logic [POOL_INDEX_W-1:0] free_first,
    input logic [POOL_INDEX_W-1:0] free_head_word,
    input logic [POOL_INDEX_W-1:0] free_tail,
    input logic [POOL_COUNT_W-1:0] free_count,
    input logic free_list_empty,
    input logic free_pending_valid,
    input logic [NUM_VENUES-1:0][POOL_COUNT_W-1:0] list_count,
    input logic [NUM_VENUES-1:0] listed,
    input logic [NUM_VENUES-1:0] single,
    input logic [NUM_VENUES-1:0] kept_listed,

    // Pool entry movements
    input logic [VENUE_INDEX_W-1:0] spill_venue,
    input gz_pkg::entry_t spill_data,
    input logic [VENUE_INDEX_W-1:0] refill_venue,
    input logic [POOL_INDEX_W-1:0] free_pending_index,
    input gz_pkg::entry_t land_entry
);

  localparam int COUNT_W = 32;

  int unsigned failures;

  logic [NUM_VENUES-1:0][COUNT_W-1:0] reserved_used;
  logic [NUM_VENUES-1:0][COUNT_W-1:0] released_unpopped;
  logic [NUM_VENUES-1:0][COUNT_W-1:0] releasable;
  logic [COUNT_W-1:0] pool_used;
  logic [NUM_VENUES-1:0] popped_before;
  logic [NUM_VENUES-1:0][COUNT_W-1:0] spill_wait;
  logic [NUM_VENUES-1:0][COUNT_W-1:0] refills_in_flight;
  gz_pkg::stamp_t [NUM_VENUES-1:0] last_popped_stamp;
  logic [NUM_VENUES-1:0] landing;
  logic [NUM_VENUES-1:0][RESERVED_DEPTH-1:0] through_pool;
  logic [NUM_VENUES-1:0][SLOT_W-1:0] stored_slot;
  logic [NUM_VENUES-1:0][SLOT_W-1:0] released_slot;
  logic [NUM_VENUES-1:0] releasing_refilled;

  // Count failed assertions for the testbench
  initial failures = 0;

  // Count reserved slots and released entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_used <= '0;
      released_unpopped <= '0;
      releasable <= '0;
    end else begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        releasable[v] <= releasable[v] + COUNT_W'(write_valid[v] || spill_move[v] ||
            (land_valid && (land_venue == VENUE_INDEX_W'(v)))) - COUNT_W'(release_take[v]);
        reserved_used[v] <= reserved_used[v]
            + COUNT_W'(write_valid[v] || refill_grant[v] || spill_move[v])
            - COUNT_W'(pop_valid && (pop_venue == VENUE_INDEX_W'(v)));
        released_unpopped[v] <= released_unpopped[v] + COUNT_W'(release_take[v])
            - COUNT_W'(pop_valid && (pop_venue == VENUE_INDEX_W'(v)));
      end
    end
  end

  // Count refills between issue and landing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refills_in_flight <= '0;
    end else begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        refills_in_flight[v] <= refills_in_flight[v] + COUNT_W'(refill_grant[v])
            - COUNT_W'(land_valid && (land_venue == VENUE_INDEX_W'(v)));
      end
    end
  end

  // Shadow the pool origin of reserved entries in landing order
  always_comb begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      landing[v] = land_valid && (land_venue == VENUE_INDEX_W'(v));
      releasing_refilled[v] = release_take[v] && through_pool[v][released_slot[v]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      through_pool  <= '0;
      stored_slot   <= '0;
      released_slot <= '0;
    end else begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        if (write_valid[v] || landing[v] || spill_move[v]) begin
          through_pool[v][stored_slot[v]] <= landing[v] || spill_move[v];
          stored_slot[v] <= stored_slot[v] + 1'b1;
        end
        if (release_take[v]) begin
          released_slot[v] <= released_slot[v] + 1'b1;
        end
      end
    end
  end

  // Count cycles a spill waits while an entry is free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spill_wait <= '0;
    end else begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        if (!spill_valid[v] || spill_grant[v] || spill_move[v]) begin
          spill_wait[v] <= '0;
        end else if (alloc_ready) begin
          spill_wait[v] <= spill_wait[v] + 1'b1;
        end
      end
    end
  end

  // Sum the listed pool entries
  always_comb begin
    pool_used = '0;
    for (int v = 0; v < NUM_VENUES; v++) begin
      pool_used += COUNT_W'(list_count[v]);
    end
  end

  // Remember the last popped stamp of each venue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      popped_before <= '0;
    end else if (head_valid) begin
      popped_before[head_venue] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid) begin
      last_popped_stamp[head_venue] <= head_stamp;
    end
  end

  // Ports
  a_tready_open :
  assert property (@(posedge clk) (rst_n && init_done) |-> (venue_tready == '1))
  else begin
    failures++;
    $error("venue_tready low while out of reset and init_done");
  end

  a_tready_closed :
  assert property (@(posedge clk) !(rst_n && init_done) |-> (venue_tready == '0))
  else begin
    failures++;
    $error("venue_tready high during reset or initialization");
  end

  // Sequencer handshakes
  a_head_follows_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |=> head_valid && (head_venue == $past(
      pop_venue
  )))
  else begin
    failures++;
    $error("head did not follow the pop");
  end

  a_head_only_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> $past(pop_valid))
  else begin
    failures++;
    $error("head_valid without a pop");
  end

  // Pool arrays
  a_ram_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_write && ram_read && (ram_write_index == ram_read_index)))
  else begin
    failures++;
    $error("pool data RAM read and written at word %0d in one cycle", ram_read_index);
  end

  a_link_bypassed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (link_write && ram_read && (link_write_index == link_read_index)) |-> link_bypass)
  else begin
    failures++;
    $error("link word %0d read and written without the bypass", link_read_index);
  end

  a_free_list_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(free_push && free_pop && (free_head == free_tail)))
  else begin
    failures++;
    $error("free list word read and written in one cycle");
  end

  a_free_first_prefetched :
  assert property (@(posedge clk) disable iff (!rst_n) !free_list_empty |-> (free_first == free_head_word))
  else begin
    failures++;
    $error("prefetched free list head %0d differs from the list word %0d", free_first, free_head_word);
  end

  a_free_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (COUNT_W'(free_count) + COUNT_W'(free_pending_valid) + pool_used) == COUNT_W'(POOL_DEPTH))
  else begin
    failures++;
    $error("free list lost or duplicated an entry: free %0d, pending %0d, listed %0d", free_count,
           free_pending_valid, pool_used);
  end

  a_free_empty_registered :
  assert property (@(posedge clk) disable iff (!rst_n) free_list_empty == (free_count == '0))
  else begin
    failures++;
    $error("free list empty flag disagrees with free_count %0d", free_count);
  end

  a_alloc_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_ready == (!free_list_empty || free_pending_valid))
  else begin
    failures++;
    $error("spill write ready flag disagrees with the free list and the pending entry");
  end

  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_venue
    // Reserved queue bounds
    a_reserved_bound :
    assert property (@(posedge clk) disable iff (!rst_n) reserved_used[v] <= COUNT_W'(RESERVED_DEPTH))
    else begin
      failures++;
      $error("venue %0d reserved queue overflowed", v);
    end

    a_store_needs_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        (write_valid[v] || refill_grant[v] || spill_move[v]) |-> room[v])
    else begin
      failures++;
      $error("venue %0d stored without room", v);
    end

    a_room_registered :
    assert property (@(posedge clk) disable iff (!rst_n)
        room[v] == (reserved_used[v] < COUNT_W'(RESERVED_DEPTH)))
    else begin
      failures++;
      $error("venue %0d room flag disagrees with its reserved count", v);
    end

    a_refill_room_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && (list_count[v] != '0) |-> (room[v] == $past(
        refill_room[v] || (pop_valid && (pop_venue == VENUE_INDEX_W'(v)))
    )))
    else begin
      failures++;
      $error("venue %0d refill grant used a room flag that differs from the reserved count", v);
    end

    a_one_store :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(write_valid[v] && (refill_grant[v] || landing[v])))
    else begin
      failures++;
      $error("venue %0d direct write beside a refill or a landing in one cycle", v);
    end

    // Overflow path ordering
    a_direct_only_when_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid[v] |-> (!spill_valid[v] && (pool_count[v] == '0)
            && (refills_in_flight[v] == '0)))
    else begin
      failures++;
      $error("venue %0d entry bypassed its own overflow path", v);
    end

    a_spill_moved_when_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        spill_move[v] |-> (spill_valid[v] && !spill_grant[v] && !write_valid[v]
            && !refill_grant[v] && !landing[v] && (pool_count[v] == '0)
            && (refills_in_flight[v] == '0)))
    else begin
      failures++;
      $error("venue %0d spill register moved past its own pool entries", v);
    end

    a_pool_limit :
    assert property (@(posedge clk) disable iff (!rst_n) (spill_valid[v] && $past(
        !spill_valid[v] || spill_grant[v] || spill_move[v]
    )) |-> $past(
        (COUNT_W'(pool_count[v]) + COUNT_W'(spill_valid[v])) < COUNT_W'(pool_limit[v])
    ))
    else begin
      failures++;
      $error("venue %0d spill register loaded at its POOL_LIMIT", v);
    end

    a_spill_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) spill_wait[v] < COUNT_W'(NUM_VENUES))
    else begin
      failures++;
      $error("venue %0d spill register waited %0d cycles with a free entry", v, spill_wait[v]);
    end

    a_pool_count_floor :
    assert property (@(posedge clk) disable iff (!rst_n) pool_count[v] >= list_count[v])
    else begin
      failures++;
      $error("venue %0d listed more pool entries than it holds", v);
    end

    a_empty_registered :
    assert property (@(posedge clk) disable iff (!rst_n) pool_empty[v] == (pool_count[v] == '0))
    else begin
      failures++;
      $error("venue %0d empty flag disagrees with its pool count %0d", v, pool_count[v]);
    end

    a_listed_registered :
    assert property (@(posedge clk) disable iff (!rst_n)
        (listed[v] == (list_count[v] != '0)) && (single[v] == (list_count[v] == POOL_COUNT_W'(1))))
    else begin
      failures++;
      $error("venue %0d list flags disagree with its list count %0d", v, list_count[v]);
    end

    a_kept_registered :
    assert property (@(posedge clk) disable iff (!rst_n)
        kept_listed[v] == (listed[v] && !(refill_grant[v] && single[v])))
    else begin
      failures++;
      $error("venue %0d kept flag disagrees with its list and refill flags", v);
    end

    a_one_landing :
    assert property (@(posedge clk) disable iff (!rst_n) !(write_valid[v] && landing[v]))
    else begin
      failures++;
      $error("venue %0d direct write and refill landing in one cycle", v);
    end

    // Late keying of refilled entries
    a_refilled_released_backlogged :
    assert property (@(posedge clk) disable iff (!rst_n) releasing_refilled[v] |-> backlogged[v])
    else begin
      failures++;
      $error("venue %0d released an entry that came through the pool without backlogged", v);
    end

    a_direct_released_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        (release_take[v] && !releasing_refilled[v] && !spill_valid[v] && (pool_count[v] == '0))
        |-> !backlogged[v])
    else begin
      failures++;
      $error("venue %0d backlogged with an empty overflow path and a direct entry", v);
    end

    // Release and pop rules
    a_release_when_unreleased :
    assert property (@(posedge clk) disable iff (!rst_n) release_take[v] |-> unreleased[v])
    else begin
      failures++;
      $error("venue %0d release_take without an unreleased entry", v);
    end

    a_release_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        COUNT_W'(release_count[v]) == releasable[v] && unreleased[v] == (release_count[v] != '0))
    else begin
      failures++;
      $error("venue %0d release count %0d, expected %0d releasable entries", v, release_count[v],
             releasable[v]);
    end

    a_pop_when_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        (pop_valid && (pop_venue == VENUE_INDEX_W'(v))) |-> (released_unpopped[v] != '0))
    else begin
      failures++;
      $error("venue %0d popped without a released entry", v);
    end

    a_arrival_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        (head_valid && (head_venue == VENUE_INDEX_W'(v)) && popped_before[v])
        |-> (head_stamp >= last_popped_stamp[v]))
    else begin
      failures++;
      $error("venue %0d entries left out of stamp order", v);
    end
  end

  // Track the place of every pool entry
  // An entry is in the free list, one venue list or the pending register. A
  // refill in flight stays the head of its list in the cycle of its read and
  // is in the pending register in the next.
  localparam int PLACE_W = VENUE_INDEX_W + 2;
  localparam logic [PLACE_W-1:0] PLACE_FREE = PLACE_W'(NUM_VENUES);
  localparam logic [PLACE_W-1:0] PLACE_PENDING = PLACE_W'(NUM_VENUES + 1);

  logic [PLACE_W-1:0] entry_place[POOL_DEPTH];
  logic [PLACE_W-1:0] alloc_place;

  assign alloc_place = free_list_empty ? PLACE_PENDING : PLACE_FREE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < POOL_DEPTH; i++) begin
        entry_place[i] <= PLACE_FREE;
      end
    end else begin
      if (free_push) entry_place[free_pending_index] <= PLACE_FREE;
      if (ram_read) entry_place[ram_read_index] <= PLACE_PENDING;
      if (ram_write) entry_place[ram_write_index] <= PLACE_W'(spill_venue);
    end
  end

  // Shadow each venue's pool entries in spill order
  logic [POOL_INDEX_W-1:0] venue_order[NUM_VENUES][POOL_DEPTH];
  logic [NUM_VENUES-1:0][POOL_INDEX_W-1:0] order_head;
  logic [NUM_VENUES-1:0][POOL_INDEX_W-1:0] order_tail;
  gz_pkg::entry_t entry_data[POOL_DEPTH];
  logic [POOL_INDEX_W-1:0] landing_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head <= '0;
      order_tail <= '0;
    end else begin
      if (ram_write) order_tail[spill_venue] <= order_tail[spill_venue] + 1'b1;
      if (ram_read) order_head[refill_venue] <= order_head[refill_venue] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write) begin
      venue_order[spill_venue][order_tail[spill_venue]] <= ram_write_index;
      entry_data[ram_write_index] <= spill_data;
    end
    if (ram_read) begin
      landing_index <= ram_read_index;
    end
  end

  // Pool entries move between places only as listed above
  a_alloc_unheld :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_write |-> (entry_place[ram_write_index] == alloc_place))
  else begin
    failures++;
    $error("pool entry %0d handed to a spill while held elsewhere", ram_write_index);
  end

  a_refill_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read |-> (entry_place[ram_read_index] == PLACE_W'(refill_venue)))
  else begin
    failures++;
    $error("pool entry %0d refilled for venue %0d, which does not hold it", ram_read_index,
           refill_venue);
  end

  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_pending_valid |-> (entry_place[free_pending_index] == PLACE_PENDING))
  else begin
    failures++;
    $error("pending free register holds entry %0d, which is not being freed", free_pending_index);
  end

  a_refill_grant_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read |-> (refill_grant == (NUM_VENUES'(1) << refill_venue)))
  else begin
    failures++;
    $error("refill read for venue %0d under refill grant %b", refill_venue, refill_grant);
  end

  // Each venue's entries leave the pool in spill order, none lost or repeated
  a_refill_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read |-> (ram_read_index == venue_order[refill_venue][order_head[refill_venue]]))
  else begin
    failures++;
    $error("venue %0d refilled pool entry %0d out of spill order", refill_venue, ram_read_index);
  end

  // A forwarded refill lands in the cycle of its read
  a_land_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_valid |-> (land_entry == entry_data[land_forwarded ? ram_read_index : landing_index]))
  else begin
    failures++;
    $error("venue %0d landed data other than pool entry %0d held", land_venue,
           land_forwarded ? ram_read_index : landing_index);
  end

  a_forward_with_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_forwarded |-> (ram_read && (land_venue == refill_venue)))
  else begin
    failures++;
    $error("forwarded landing without a refill read of venue %0d", land_venue);
  end

endmodule

bind gz_ingress gz_ingress_chk #(
    .NUM_VENUES(NUM_VENUES),
    .RESERVED_DEPTH(RESERVED_DEPTH),
    .POOL_DEPTH(POOL_DEPTH)
) u_ingress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(state.init_done),
    .venue_tready(venue_tready),
    .pool_limit(config_bus.active.pool_limit),
    .unreleased(queue.unreleased),
    .release_count(queue.release_count),
    .backlogged(queue.backlogged),
    .release_take(queue.release_take),
    .pop_valid(queue.pop_valid),
    .pop_venue(queue.pop_venue),
    .head_valid(queue.head_valid),
    .head_venue(queue.head_venue),
    .head_stamp(queue.head.stamp),
    .write_valid(write_valid),
    .room(room),
    .refill_room(refill_room),
    .spill_valid(spill_valid),
    .spill_grant(spill_grant),
    .spill_move(spill_move),
    .alloc_ready(u_pool.alloc_ready),
    .pool_count(pool_count),
    .pool_empty(pool_empty),
    .refill_grant(refill_grant),
    .land_valid(land_valid),
    .land_venue(land_venue),
    .land_forwarded(u_pool.forward_valid),
    .ram_write(u_pool.spill_go),
    .ram_write_index(u_pool.alloc_index),
    .ram_read(u_pool.refill_go),
    .ram_read_index(u_pool.refill_index),
    .link_write(u_pool.link_write),
    .link_write_index(u_pool.link_write_index),
    .link_read_index(u_pool.refill_index),
    .link_bypass(u_pool.link_bypass),
    .free_push(u_pool.free_push),
    .free_pop(u_pool.free_pop),
    .free_head(u_pool.free_second_pointer - 1'b1),
    .free_first(u_pool.free_first),
    .free_head_word(u_pool.free_list[u_pool.free_second_pointer-1'b1]),
    .free_tail(u_pool.free_tail),
    .free_count(u_pool.free_count),
    .free_list_empty(u_pool.free_list_empty),
    .free_pending_valid(u_pool.free_pending_valid),
    .list_count(u_pool.list_count),
    .listed(u_pool.listed),
    .single(u_pool.single),
    .kept_listed(u_pool.kept_listed),
    .spill_venue(u_pool.spill_venue),
    .spill_data(u_pool.spill_data),
    .refill_venue(u_pool.refill_venue),
    .free_pending_index(u_pool.free_pending_index),
    .land_entry(land_entry)
);
