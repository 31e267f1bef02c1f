// Sequencer formal harness

`ifndef CHECK_ORDER
`define CHECK_ORDER 1'b0
`endif
`ifndef CHECK_ISOLATION
`define CHECK_ISOLATION 1'b0
`endif
`ifndef CHECK_WORK
`define CHECK_WORK 1'b0
`endif
`ifndef CHECK_COVER
`define CHECK_COVER 1'b0
`endif
`ifndef CHECK_ENTRY_ORDER
`define CHECK_ENTRY_ORDER `CHECK_ORDER
`endif
`ifndef CHECK_KEYS
`define CHECK_KEYS `CHECK_ORDER
`endif
`ifndef CHECK_INVARIANTS
`define CHECK_INVARIANTS (`CHECK_ORDER || `CHECK_ISOLATION)
`endif

module seq_formal
  import gz_pkg::*;
#(
    parameter int RESERVED = 4,
    parameter bit FIXED_SETTINGS = 1'b0,
    parameter int TIME_BITS = TIME_W,
    parameter logic [3:0] FLOOD = 4'b0101,
    parameter logic [3:0] ZERO_SHARE = 4'b0000,
    parameter int FIRST_STAMP = 1,
    parameter bit EAGER_REFILL = 1'b0
) (
    input logic clk,

    // Free environment choices
    input logic [3:0] arrive,
    input logic [3:0] refill_choice,
    input logic [1:0] returned_choice,
    input logic sweep_choice,
    input logic [3:0][SHARE_W-1:0] share_choice,
    input logic [3:0][CREDIT_MAX_W-1:0] credit_max_choice,
    input logic watch_choice,
    input logic [1:0] watch_venue_choice
);

  localparam int VENUES = 4;
  localparam int EGRESS = 2;
  localparam int LEVELS = 2;
  localparam int OVERFLOW = 2;
  localparam int INIT_CYCLES = 2;
  localparam int SLOT_W = $clog2(RESERVED);

  // Reset in the first cycle
  logic reset_done = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) reset_done <= 1'b1;
  assign rst_n = reset_done;

  // Advance time by one every cycle, never wrapping
  // A bounded run may count time in fewer bits, zero-extended, because it
  // ends long before the count could wrap.
  logic [TIME_BITS-1:0] time_count;
  stamp_t time_ns;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_count <= '0;
    end else begin
      time_count <= time_count + 1'b1;
    end
  end

  assign time_ns = stamp_t'(time_count);

  // Stamp of an entry first releasable in this cycle
  stamp_t release_time;

  assign release_time = (time_ns >= 64'd3) ? time_ns - 64'd3 : '0;

  always_comb begin
    assume (!time_count[TIME_BITS-1]);
  end

  gz_config_if config_bus ();
  gz_queue_if #(.NUM_VENUES(VENUES)) queue_bus ();
  gz_walk_if walk_bus ();
  gz_credit_if credit_bus ();
  gz_op_if op_bus ();

  gz_sequencer #(
      .NUM_VENUES(VENUES),
      .RESERVED_DEPTH(RESERVED),
      .EGRESS_DEPTH(EGRESS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .config_bus(config_bus.user),
      .queue(queue_bus.sequencer),
      .walk(walk_bus.issue),
      .credit(credit_bus.sequencer),
      .op_out(op_bus.source)
  );

  // Hold the configuration chosen at reset
  logic [VENUES-1:0][SHARE_W-1:0] share;
  logic [VENUES-1:0][CREDIT_MAX_W-1:0] credit_max;

  // Fixed settings: the flooding venues outside ZERO_SHARE share the whole 224
  // equally, and every venue may hold as many credits as its queue
  localparam logic [3:0] PAID = FLOOD & ~ZERO_SHARE;
  localparam int PAYING = int'(PAID[0]) + int'(PAID[1]) + int'(PAID[2]) + int'(PAID[3]);
  localparam logic [SHARE_W-1:0] FLOOD_SHARE = SHARE_W'(SHARE_TOTAL_MAX / ((PAYING > 0) ? PAYING : 1));
  localparam logic [VENUES-1:0][SHARE_W-1:0] FIXED_SHARE = {
    PAID[3] ? FLOOD_SHARE : '0,
    PAID[2] ? FLOOD_SHARE : '0,
    PAID[1] ? FLOOD_SHARE : '0,
    PAID[0] ? FLOOD_SHARE : '0
  };

  if (FIXED_SETTINGS) begin : g_fixed
    assign share = FIXED_SHARE;
    assign credit_max = {VENUES{CREDIT_MAX_W'(RESERVED)}};
  end else begin : g_chosen
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        share <= share_choice;
        credit_max <= credit_max_choice;
      end
    end
  end

  always_comb begin
    config_bus.active = '0;
    for (int v = 0; v < VENUES; v++) begin
      config_bus.active.share[v] = share[v];
      config_bus.active.credit_max[v] = credit_max[v];
    end
    config_bus.epoch = '0;
    config_bus.halt = '0;
    config_bus.commit = 1'b0;
    config_bus.resync = '0;
  end

  always_comb begin
    if (rst_n) begin
      assume (32'(share[0]) + 32'(share[1]) + 32'(share[2]) + 32'(share[3]) <= SHARE_TOTAL_MAX);
      for (int v = 0; v < VENUES; v++) begin
        assume (credit_max[v] != '0);
        assume (credit_max[v] <= CREDIT_MAX_W'(RESERVED));
      end
    end
  end

  // Run a short init, then sweep whenever the environment likes
  logic [1:0] init_count;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_count <= '0;
    end else if (init_count != 2'(INIT_CYCLES)) begin
      init_count <= init_count + 2'd1;
    end
  end

  assign walk_bus.init_active = rst_n && init_count != 2'(INIT_CYCLES);
  assign walk_bus.init_symbol = '0;
  assign walk_bus.sweep_active = sweep_choice;
  assign walk_bus.sweep_symbol = '0;
  assign walk_bus.effective_mask = '1;

  // Return egress credit for ops in flight only
  logic [7:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + 8'(credit_bus.issue) - 8'(returned_choice);
    end
  end

  assign credit_bus.returned = returned_choice;

  always_comb begin
    if (rst_n) begin
      assume (returned_choice != 2'd3);
      assume (8'(returned_choice) <= in_flight);
    end
  end

  // Reserved queues of the ingress, with a short overflow path for the
  // flooding venues. A direct write at cycle t carries the stamp of a beat
  // accepted at t - 2, so it becomes releasable at t + 1 = acceptance + 3.
  logic [VENUES-1:0] place;
  logic [VENUES-1:0] room;
  logic [VENUES-1:0] refill_room;
  logic [VENUES-1:0] refill_room_q;
  logic [VENUES-1:0] write_valid;
  logic [VENUES-1:0] spill;
  logic [VENUES-1:0] refill_reserve;
  logic [VENUES-1:0] land_valid;
  logic [VENUES-1:0] release_refilled;
  logic [VENUES-1:0] overflow_busy;
  logic [VENUES-1:0] popped;
  entry_t write_entry[VENUES];
  entry_t land_entry[VENUES];
  entry_t head_entry[VENUES];
  stamp_t spill_stamp[VENUES][OVERFLOW];
  logic [1:0] spill_count[VENUES];
  logic [VENUES-1:0] flight_valid;
  stamp_t flight_stamp[VENUES];
  stamp_t arrival_stamp;

  assign arrival_stamp = stamp_t'(time_count - TIME_BITS'(2));

  for (genvar v = 0; v < VENUES; v++) begin : g_queue
    assign place[v] = rst_n && arrive[v] && (time_ns >= 64'(FIRST_STAMP + 2));
    assign popped[v] = queue_bus.pop_valid && (queue_bus.pop_venue == venue_t'(v));
    assign overflow_busy[v] = (spill_count[v] != '0) || flight_valid[v];
    assign write_valid[v] = place[v] && room[v] && !overflow_busy[v];
    assign spill[v] = FLOOD[v] && place[v] && !write_valid[v] && (spill_count[v] < 2'(OVERFLOW));
    assign refill_reserve[v] = FLOOD[v] && rst_n && (EAGER_REFILL || refill_choice[v]) &&
        (spill_count[v] != '0) && refill_room_q[v];
    assign land_valid[v] = flight_valid[v];

    always_comb begin
      write_entry[v] = '0;
      write_entry[v].stamp = arrival_stamp;
      land_entry[v] = '0;
      land_entry[v].stamp = flight_stamp[v];
    end

    gz_ingress_reserved #(
        .RESERVED_DEPTH(RESERVED)
    ) u_reserved (
        .clk(clk),
        .rst_n(rst_n),
        .write_valid(write_valid[v]),
        .write_entry(write_entry[v]),
        .refill_reserve(refill_reserve[v]),
        .land_valid(land_valid[v]),
        .land_entry(land_entry[v]),
        .room(room[v]),
        .refill_room(refill_room[v]),
        .release_take(queue_bus.release_take[v]),
        .unreleased(queue_bus.unreleased[v]),
        .release_count(queue_bus.release_count[v]),
        .release_stamp(queue_bus.release_stamp[v]),
        .release_refilled(release_refilled[v]),
        .pop(popped[v]),
        .head_entry(head_entry[v])
    );

    // Hold spilled entries in arrival order and refill the oldest
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        spill_count[v] <= '0;
        flight_valid[v] <= 1'b0;
        refill_room_q[v] <= 1'b0;
      end else begin
        spill_count[v] <= spill_count[v] + 2'(spill[v]) - 2'(refill_reserve[v]);
        flight_valid[v] <= refill_reserve[v];
        refill_room_q[v] <= refill_room[v] || popped[v];
      end
    end

    always_ff @(posedge clk) begin
      if (refill_reserve[v]) begin
        flight_stamp[v] <= spill_stamp[v][0];
      end
      if (refill_reserve[v]) begin
        spill_stamp[v][0] <= spill_stamp[v][1];
      end
      if (spill[v]) begin
        spill_stamp[v][32'(spill_count[v])-32'(refill_reserve[v])] <= arrival_stamp;
      end
    end
  end

  // Shadow the pool origin of every reserved slot
  logic [RESERVED-1:0] through_pool[VENUES];

  for (genvar v = 0; v < VENUES; v++) begin : g_origin
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        through_pool[v] <= '0;
      end else if (write_valid[v] || land_valid[v]) begin
        through_pool[v][SLOT_W'(g_queue[v].u_reserved.landed_pointer)] <= land_valid[v];
      end
    end
  end

  // Key refilled entries late, as the ingress does
  assign queue_bus.backlogged = overflow_busy | release_refilled;

  // Register the popped head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_bus.head_valid <= 1'b0;
    end else begin
      queue_bus.head_valid <= queue_bus.pop_valid;
    end
    if (queue_bus.pop_valid) begin
      queue_bus.head_venue <= queue_bus.pop_venue;
      queue_bus.head <= head_entry[queue_bus.pop_venue[1:0]];
    end
  end

  // Views of the reserved queues
  localparam int POINTER_W = SLOT_W + 1;
  localparam int HELD_W = $clog2(2 * LEVELS + 3);

  logic [POINTER_W-1:0] pop_pointer[VENUES];
  logic [POINTER_W-1:0] landed_pointer[VENUES];
  logic [POINTER_W-1:0] release_pointer[VENUES];
  logic [POINTER_W-1:0] alloc_pointer[VENUES];
  logic [POINTER_W-1:0] stored_count[VENUES];
  logic [POINTER_W-1:0] released_count[VENUES];
  logic [POINTER_W-1:0] unreleased_count[VENUES];
  stamp_t slot_stamp[VENUES][RESERVED];
  logic [RESERVED-1:0] slot_refilled[VENUES];
  logic [VENUES-1:0] candidate_refilled;
  logic [VENUES-1:0] room_for_two;
  logic [HELD_W-1:0] spare_held[VENUES];
  logic [HELD_W-1:0] credit_held[VENUES];
  logic [HELD_W-1:0] on_time_left[VENUES];
  logic [VENUES-1:0] leaf_late;
  logic [VENUES-1:0] leaf_late_after;
  token_t release_token[VENUES];

  for (genvar v = 0; v < VENUES; v++) begin : g_view
    assign pop_pointer[v] = g_queue[v].u_reserved.pop_pointer;
    assign landed_pointer[v] = g_queue[v].u_reserved.landed_pointer;
    assign release_pointer[v] = g_queue[v].u_reserved.release_pointer;
    assign alloc_pointer[v] = g_queue[v].u_reserved.alloc_pointer;
    assign stored_count[v] = landed_pointer[v] - pop_pointer[v];
    assign released_count[v] = release_pointer[v] - pop_pointer[v];
    assign unreleased_count[v] = landed_pointer[v] - release_pointer[v];
    assign slot_refilled[v] = g_queue[v].u_reserved.slot_refilled;
    assign candidate_refilled[v] = g_queue[v].u_reserved.candidate_refilled;
    assign room_for_two[v] = g_queue[v].u_reserved.room_for_two;
    assign spare_held[v] = dut.g_venue[v].u_leaf.spare_held;
    assign credit_held[v] = dut.g_venue[v].u_leaf.credit_held;
    assign on_time_left[v] = dut.g_venue[v].u_leaf.on_time_left;
    assign leaf_late[v] = dut.g_venue[v].u_leaf.late;
    assign leaf_late_after[v] = dut.g_venue[v].u_leaf.late_after;
    assign release_token[v] = dut.g_venue[v].u_leaf.token;

    for (genvar s = 0; s < RESERVED; s++) begin : g_slot
      assign slot_stamp[v][s] = g_queue[v].u_reserved.slot[s].stamp;
    end
  end

  // Views of the trees, in heap numbering with leaf v at VENUES + v
  localparam int NODES = 2 * VENUES - 1;

  logic [NODES:1] credit_valid;
  logic [NODES:1] credit_full;
  logic [NODES:1] credit_pop;
  logic [NODES:1] credit_push;
  token_t [NODES:1] credit_head;
  token_t [NODES:1] credit_tail;
  stamp_t [VENUES-1:2] credit_floor;
  stamp_t [VENUES-1:2] spare_floor;
  logic [VENUES-1:1] right_older;
  logic [VENUES-1:1] take_left;
  logic [VENUES-1:1] take_right;
  logic [VENUES-1:1] right_chosen;
  logic [NODES:1] spare_valid;
  logic [NODES:1] spare_full;
  token_t [NODES:1] spare_head;
  token_t [NODES:1] spare_tail;

  assign credit_valid = dut.u_credit_tree.valid;
  assign credit_head = dut.u_credit_tree.tokens;
  assign credit_pop = dut.u_credit_tree.pop;
  assign credit_floor = dut.u_credit_tree.floor_key;
  assign spare_floor = dut.u_spare_tree.floor_key;
  assign spare_valid = dut.u_spare_tree.valid;
  assign spare_head = dut.u_spare_tree.tokens;

  for (genvar n = 1; n < VENUES; n++) begin : g_node_view
    assign credit_full[n] = dut.u_credit_tree.g_node[n].u_node.u_fifo.tail_valid;
    assign credit_tail[n] = dut.u_credit_tree.g_node[n].u_node.u_fifo.tail_token;
    assign credit_push[n] = credit_pop[2*n] || credit_pop[2*n+1];
    assign right_older[n] = dut.u_credit_tree.g_node[n].u_node.right_older;
    assign take_left[n] = dut.u_credit_tree.g_node[n].u_node.take_left;
    assign take_right[n] = dut.u_credit_tree.g_node[n].u_node.take_right;
    assign right_chosen[n] = dut.u_credit_tree.g_node[n].u_node.right_chosen;
    assign spare_full[n] = dut.u_spare_tree.g_node[n].u_node.u_fifo.tail_valid;
    assign spare_tail[n] = dut.u_spare_tree.g_node[n].u_node.u_fifo.tail_token;
  end

  for (genvar v = 0; v < VENUES; v++) begin : g_leaf_view
    assign credit_full[VENUES+v] = dut.g_venue[v].u_leaf.u_credit_fifo.tail_valid;
    assign credit_tail[VENUES+v] = dut.g_venue[v].u_leaf.u_credit_fifo.tail_token;
    assign credit_push[VENUES+v] = dut.pay[v];
    assign spare_full[VENUES+v] = dut.g_venue[v].u_leaf.u_spare_fifo.tail_valid;
    assign spare_tail[VENUES+v] = dut.g_venue[v].u_leaf.u_spare_fifo.tail_token;
  end

  function automatic logic token_before(token_t first, token_t second);
    return first.key < second.key || (first.key == second.key && first.venue < second.venue);
  endfunction

  function automatic logic token_not_after(token_t first, token_t second);
    return first.key < second.key || (first.key == second.key && first.venue <= second.venue);
  endfunction

  // True when node top lies strictly above node
  function automatic logic above(int top, int node);
    logic found;
    found = 1'b0;
    if (node >= 2 * VENUES) begin
      return 1'b0;
    end
    for (int level = 1; level <= LEVELS; level++) begin
      found |= (node >> level) == top;
    end
    return found;
  endfunction

  // Backlog of each venue as the keying rule states it
  // A venue stays backlogged in the cycle after a backlogged cycle in which
  // an entry waited for its release.
  logic [VENUES-1:0] backlogged_now;
  logic [VENUES-1:0] backlog_after;

  always_comb begin
    for (int v = 0; v < VENUES; v++) begin
      backlogged_now[v] = overflow_busy[v] || spare_held[v] != '0 || backlog_after[v] ||
          (queue_bus.unreleased[v] && through_pool[v][SLOT_W'(release_pointer[v])]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog_after <= '0;
    end else begin
      backlog_after <= backlogged_now & queue_bus.unreleased;
    end
  end

  // Conformance of each venue in this cycle, and the time its current run began
  localparam int TAG_W = 3;
  localparam int TOKEN_TAG = 0;
  localparam int ENTRY_TAG = 1;
  localparam int LATE_TAG = 2;

  logic [NODES:1][TAG_W-1:0] tag_head;
  logic [NODES:1][TAG_W-1:0] tag_tail;
  logic [VENUES-1:0] pool_waiting;
  logic [VENUES-1:0] late_waiting;
  logic [VENUES-1:0] conform_now;
  logic [VENUES-1:0] candidate_ok;
  stamp_t conform_since[VENUES];

  always_comb begin
    logic [SLOT_W-1:0] offset;
    for (int v = 0; v < VENUES; v++) begin
      pool_waiting[v] = 1'b0;
      for (int s = 0; s < RESERVED; s++) begin
        offset = SLOT_W'(s) - pop_pointer[v][SLOT_W-1:0];
        if (through_pool[v][s] && POINTER_W'(offset) < stored_count[v]) begin
          pool_waiting[v] = 1'b1;
        end
      end
      late_waiting[v] = 1'b0;
      for (int n = 1; n <= NODES; n++) begin
        late_waiting[v] |= credit_valid[n] && credit_head[n].venue == venue_t'(v) && tag_head[n][LATE_TAG];
        late_waiting[v] |= credit_full[n] && credit_tail[n].venue == venue_t'(v) && tag_tail[n][LATE_TAG];
      end
      conform_now[v] = !backlogged_now[v] && !pool_waiting[v] && !late_waiting[v] &&
          !(queue_bus.release_take[v] && !dut.pay[v]);
      candidate_ok[v] = queue_bus.unreleased[v] && queue_bus.release_stamp[v] >= conform_since[v];
    end
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < VENUES; v++) begin
      if (!rst_n) begin
        conform_since[v] <= '0;
      end else if (!conform_now[v]) begin
        conform_since[v] <= time_ns + 1'b1;
      end
    end
  end

  // Tag every credit token as it is released and follow it up the tree
  logic [NODES:1][TAG_W-1:0] push_tag;

  always_comb begin
    for (int n = 1; n < VENUES; n++) begin
      push_tag[n] = credit_pop[2*n+1] ? tag_head[2*n+1] : tag_head[2*n];
    end
    for (int v = 0; v < VENUES; v++) begin
      push_tag[VENUES+v][TOKEN_TAG] = conform_now[v];
      push_tag[VENUES+v][ENTRY_TAG] = conform_now[v] && candidate_ok[v];
      push_tag[VENUES+v][LATE_TAG] = backlogged_now[v];
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 1; n <= NODES; n++) begin
      if (credit_pop[n] && credit_full[n]) begin
        tag_head[n] <= tag_tail[n];
      end else if (credit_push[n] && (!credit_valid[n] || credit_pop[n])) begin
        tag_head[n] <= push_tag[n];
      end
      if (credit_push[n] && credit_valid[n] && !credit_pop[n]) begin
        tag_tail[n] <= push_tag[n];
      end
    end
  end

  // Watched token: one conforming entry, picked at its release and followed
  // to its grant
  localparam int NODE_W = $clog2(NODES + 1);
  localparam int COUNT_W = 5;

  logic watch_used;
  logic watching;
  logic [1:0] watch_venue;
  stamp_t watch_key;
  logic [NODE_W-1:0] watch_node;
  logic watch_slot;
  logic [COUNT_W-1:0] watch_count;
  logic [VENUES-1:0] watch_lapsed;
  token_t watch_token;
  logic watch_pick;
  logic watch_granted;
  logic [NODE_W-1:0] watch_parent;

  assign watch_token.key = watch_key;
  assign watch_token.venue = venue_t'(watch_venue);
  assign watch_pick = rst_n && !watching && !watch_used && watch_choice && dut.pay[watch_venue_choice] &&
      push_tag[VENUES+32'(watch_venue_choice)][ENTRY_TAG];
  assign watch_granted = watching && watch_node == NODE_W'(1) && !watch_slot && credit_pop[1];
  assign watch_parent = watch_node >> 1;

  // Other grants, as the isolation bound counts them
  // In the cycle of the pick the new watched token is the reference, because
  // the registered one is still the previous watch.
  token_t count_token;
  logic grant_other;
  logic [VENUES-1:0] lapsed_next;
  int lapsed_count;
  int isolation_bound;

  assign count_token.key = watching ? watch_key : queue_bus.release_stamp[watch_venue_choice];
  assign count_token.venue = watching ? venue_t'(watch_venue) : venue_t'(watch_venue_choice);
  assign grant_other = queue_bus.pop_valid &&
      !(credit_pop[1] && tag_head[1][TOKEN_TAG] && token_before(credit_head[1], count_token));
  assign lapsed_next = watch_lapsed | ~conform_now;

  always_comb begin
    lapsed_count = 0;
    for (int v = 0; v < VENUES; v++) begin
      lapsed_count += int'(lapsed_next[v]);
    end
  end

  assign isolation_bound = (LEVELS + 2) + (2 * LEVELS + 2) * lapsed_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_used <= 1'b0;
      watching <= 1'b0;
    end else if (watch_pick) begin
      watch_used <= 1'b1;
      watching <= 1'b1;
      watch_venue <= watch_venue_choice;
      watch_key <= queue_bus.release_stamp[watch_venue_choice];
      watch_node <= NODE_W'(VENUES + 32'(watch_venue_choice));
      watch_slot <= credit_valid[VENUES+32'(watch_venue_choice)] &&
          !credit_pop[VENUES+32'(watch_venue_choice)];
      watch_count <= COUNT_W'(grant_other);
      watch_lapsed <= ~conform_now;
    end else if (watching) begin
      if (credit_pop[watch_node]) begin
        if (watch_slot) begin
          watch_slot <= 1'b0;
        end else if (watch_node == NODE_W'(1)) begin
          watching <= 1'b0;
        end else begin
          watch_node <= watch_parent;
          watch_slot <= credit_valid[watch_parent] && !credit_pop[watch_parent];
        end
      end
      // Hold the count at its top, which lies past every bound
      if (grant_other && !watch_granted && watch_count != '1) begin
        watch_count <= watch_count + 1'b1;
      end
      watch_lapsed <= lapsed_next;
    end
  end

  // Order: no conforming entry with a later stamp is granted before the
  // watched one
  always_comb begin
    if (`CHECK_ORDER && rst_n && watching && credit_pop[1] && !watch_granted && tag_head[1][ENTRY_TAG]) begin
      a_order : assert (!token_before(watch_token, credit_head[1]));
    end
  end

  // Watched entry: the entry the watched token was released for, followed
  // until its venue pops it, whichever token does
  logic [RESERVED-1:0] slot_covered[VENUES];
  logic watch_entry;
  logic [POINTER_W-1:0] watch_entry_pointer;
  logic [1:0] pop_index;
  token_t pop_token;
  logic pop_covered;

  for (genvar v = 0; v < VENUES; v++) begin : g_covered
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_covered[v] <= '0;
      end else if (queue_bus.release_take[v]) begin
        slot_covered[v][release_pointer[v][SLOT_W-1:0]] <= push_tag[VENUES+v][ENTRY_TAG];
      end
    end
  end

  assign pop_index = queue_bus.pop_venue[1:0];
  assign pop_token.key = slot_stamp[pop_index][pop_pointer[pop_index][SLOT_W-1:0]];
  assign pop_token.venue = queue_bus.pop_venue;
  assign pop_covered = slot_covered[pop_index][pop_pointer[pop_index][SLOT_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_entry <= 1'b0;
    end else if (watch_pick) begin
      watch_entry <= 1'b1;
      watch_entry_pointer <= release_pointer[watch_venue_choice];
    end else if (watch_entry && popped[watch_venue] && pop_pointer[watch_venue] == watch_entry_pointer) begin
      watch_entry <= 1'b0;
    end
  end

  // Entry order: no conforming entry with a later stamp is issued before the
  // watched entry
  always_comb begin
    if (`CHECK_ENTRY_ORDER && rst_n && watch_entry && queue_bus.pop_valid && pop_index != watch_venue && pop_covered) begin
      a_entry_order : assert (!token_before(watch_token, pop_token));
    end
  end

  // Isolation: other grants while the watched token waits
  always_comb begin
    if (`CHECK_ISOLATION && rst_n && watch_granted) begin
      a_isolation : assert (int'(watch_count) <= isolation_bound);
    end
  end

  // Keying rule: a backlogged venue takes the later of the stamp and the
  // release time
  logic ok_key_rule;

  always_comb begin
    ok_key_rule = 1'b1;
    for (int v = 0; v < VENUES; v++) begin
      if (queue_bus.release_take[v]) begin
        ok_key_rule &= release_token[v].venue == venue_t'(v) && release_token[v].key ==
            ((backlogged_now[v] && queue_bus.release_stamp[v] < release_time) ? release_time :
            queue_bus.release_stamp[v]);
      end
    end
  end

  always_comb begin
    if (`CHECK_KEYS && rst_n) begin
      a_key_rule : assert (ok_key_rule);
    end
  end

  // Invariants for the induction step
  stamp_t fresh_time;
  logic ok_time;
  logic ok_fifos;
  logic ok_keys_past;
  logic ok_floor_past;
  logic ok_floors;
  logic ok_heap;
  logic [NODES:1] arrive_any;
  stamp_t [NODES:1] arrive_least;
  logic ok_pointers;
  logic ok_candidate_registers;
  logic ok_stamps;
  logic ok_spare;
  logic ok_nodes;
  logic ok_tokens;
  logic ok_candidates;
  logic ok_watch;

  assign fresh_time = (time_ns >= 64'd2) ? time_ns - 64'd2 : '0;
  assign ok_time = dut.release_time == release_time && dut.fresh_time == fresh_time &&
      backlog_after == leaf_late_after && backlogged_now == leaf_late;

  // Every tail sits behind a head, no earlier in the credit tree, and leaves
  // hold their own venue
  always_comb begin
    ok_fifos = 1'b1;
    for (int n = 1; n <= NODES; n++) begin
      ok_fifos &= !credit_full[n] || (credit_valid[n] && credit_head[n].key <= credit_tail[n].key);
      ok_fifos &= !spare_full[n] || spare_valid[n];
    end
    for (int n = 1; n < VENUES; n++) begin
      ok_fifos &= !credit_valid[n] || above(n, VENUES + 32'(credit_head[n].venue));
      ok_fifos &= !credit_full[n] || above(n, VENUES + 32'(credit_tail[n].venue));
      ok_fifos &= !spare_valid[n] || above(n, VENUES + 32'(spare_head[n].venue));
      ok_fifos &= !spare_full[n] || above(n, VENUES + 32'(spare_tail[n].venue));
    end
    for (int v = 0; v < VENUES; v++) begin
      ok_fifos &= !credit_valid[VENUES+v] || credit_head[VENUES+v].venue == venue_t'(v);
      ok_fifos &= !credit_full[VENUES+v] || credit_tail[VENUES+v].venue == venue_t'(v);
      ok_fifos &= !spare_valid[VENUES+v] || spare_head[VENUES+v].venue == venue_t'(v);
      ok_fifos &= !spare_full[VENUES+v] || spare_tail[VENUES+v].venue == venue_t'(v);
    end
  end

  // A merge node keeps the compare of two held heads in a register, and its
  // registered pick takes a held head that nothing held or still arriving on
  // the other side precedes
  always_comb begin
    ok_nodes = 1'b1;
    for (int n = 1; n < VENUES; n++) begin
      if (credit_valid[2*n] && credit_valid[2*n+1]) begin
        ok_nodes &= right_older[n] == (credit_head[2*n+1].key < credit_head[2*n].key);
      end
      ok_nodes &= !(take_left[n] && take_right[n]);
      ok_nodes &= !take_left[n] || (credit_valid[2*n] && !right_chosen[n]);
      ok_nodes &= !take_right[n] || (credit_valid[2*n+1] && right_chosen[n]);
      if (take_left[n]) begin
        ok_nodes &= credit_valid[2*n+1] ? !right_older[n] :
            (!arrive_any[2*n+1] || credit_head[2*n].key <= arrive_least[2*n+1]);
      end
      if (take_right[n]) begin
        ok_nodes &= credit_valid[2*n] ? right_older[n] :
            (!arrive_any[2*n] || credit_head[2*n+1].key < arrive_least[2*n]);
      end
    end
  end

  // Credit keys lie before the release time, and floors not after the fresh
  // time
  always_comb begin
    ok_keys_past = 1'b1;
    for (int n = 1; n <= NODES; n++) begin
      ok_keys_past &= !credit_valid[n] || credit_head[n].key < release_time;
      ok_keys_past &= !credit_full[n] || credit_tail[n].key < release_time;
    end
    ok_floor_past = 1'b1;
    for (int c = 2; c < VENUES; c++) begin
      ok_floor_past &= credit_floor[c] <= fresh_time;
    end
  end

  // Least key that can still arrive at each position of the credit tree,
  // from the tokens below it and the unreleased entries in its subtree. An
  // entry of a backlogged venue, or one that came through the pool, will be
  // keyed no earlier than the release time.
  always_comb begin
    logic [SLOT_W-1:0] index;
    stamp_t least;
    for (int v = 0; v < VENUES; v++) begin
      arrive_any[VENUES+v] = 1'b0;
      arrive_least[VENUES+v] = '1;
      for (int i = 0; i < RESERVED; i++) begin
        index = release_pointer[v][SLOT_W-1:0] + SLOT_W'(i);
        least = (backlogged_now[v] || slot_refilled[v][index]) ? release_time : slot_stamp[v][index];
        if (POINTER_W'(i) < unreleased_count[v]) begin
          arrive_any[VENUES+v] = 1'b1;
          arrive_least[VENUES+v] = (least < arrive_least[VENUES+v]) ? least : arrive_least[VENUES+v];
        end
      end
    end
    for (int c = VENUES - 1; c >= 1; c--) begin
      arrive_any[c] = 1'b0;
      arrive_least[c] = '1;
      for (int m = 2 * c; m <= 2 * c + 1; m++) begin
        if (arrive_any[m] && arrive_least[m] < arrive_least[c]) begin
          arrive_least[c] = arrive_least[m];
        end
        if (credit_valid[m] && credit_head[m].key < arrive_least[c]) begin
          arrive_least[c] = credit_head[m].key;
        end
        if (credit_full[m] && credit_tail[m].key < arrive_least[c]) begin
          arrive_least[c] = credit_tail[m].key;
        end
        arrive_any[c] |= arrive_any[m] || credit_valid[m];
      end
    end
  end

  // Every key that can still arrive at a position is no earlier than its
  // floor, and no earlier than the tokens held there
  always_comb begin
    ok_floors = 1'b1;
    for (int c = 2; c < VENUES; c++) begin
      ok_floors &= !arrive_any[c] || arrive_least[c] >= credit_floor[c];
    end
    ok_heap = 1'b1;
    for (int n = 1; n <= NODES; n++) begin
      ok_heap &= !credit_valid[n] || !arrive_any[n] || arrive_least[n] >= credit_head[n].key;
      ok_heap &= !credit_full[n] || !arrive_any[n] || arrive_least[n] >= credit_tail[n].key;
    end
  end

  // Pointers, release count, candidate registers and stamps of each reserved
  // queue
  always_comb begin
    logic [SLOT_W-1:0] index;
    logic [SLOT_W-1:0] after;
    ok_pointers = 1'b1;
    ok_candidate_registers = 1'b1;
    ok_stamps = 1'b1;
    for (int v = 0; v < VENUES; v++) begin
      ok_pointers &= stored_count[v] <= POINTER_W'(RESERVED);
      ok_pointers &= released_count[v] <= stored_count[v];
      ok_pointers &= POINTER_W'(alloc_pointer[v] - pop_pointer[v]) <= POINTER_W'(RESERVED);
      ok_pointers &= room[v] == (POINTER_W'(alloc_pointer[v] - pop_pointer[v]) < POINTER_W'(RESERVED));
      ok_pointers &= room_for_two[v] ==
          (POINTER_W'(alloc_pointer[v] - pop_pointer[v]) < POINTER_W'(RESERVED - 1));
      ok_pointers &= !refill_room_q[v] || spill_count[v] == '0 ||
          POINTER_W'(alloc_pointer[v] - pop_pointer[v]) < POINTER_W'(RESERVED);
      ok_pointers &= POINTER_W'(alloc_pointer[v] - landed_pointer[v]) == POINTER_W'(flight_valid[v]);
      ok_pointers &= through_pool[v] == slot_refilled[v];
      ok_pointers &= 32'(queue_bus.release_count[v]) == 32'(unreleased_count[v]);
      ok_pointers &= 32'(spill_count[v]) <= OVERFLOW;
      if (queue_bus.unreleased[v]) begin
        index = release_pointer[v][SLOT_W-1:0];
        ok_candidate_registers &= queue_bus.release_stamp[v] == slot_stamp[v][index];
        ok_candidate_registers &= candidate_refilled[v] == slot_refilled[v][index];
      end
      for (int i = 0; i < RESERVED; i++) begin
        index = release_pointer[v][SLOT_W-1:0] + SLOT_W'(i);
        after = index + 1'b1;
        if (POINTER_W'(i) < unreleased_count[v]) begin
          ok_stamps &= slot_stamp[v][index] <= release_time && slot_stamp[v][index] >= stamp_t'(FIRST_STAMP);
        end
        if (POINTER_W'(i + 1) < unreleased_count[v] && !slot_refilled[v][index] && !slot_refilled[v][after]) begin
          ok_stamps &= slot_stamp[v][index] < slot_stamp[v][after];
        end
      end
      ok_stamps &= !flight_valid[v] || (flight_stamp[v] <= release_time && flight_stamp[v] >= stamp_t'(FIRST_STAMP));
      for (int i = 0; i < OVERFLOW; i++) begin
        ok_stamps &= 32'(spill_count[v]) <= i ||
            (spill_stamp[v][i] <= release_time && spill_stamp[v][i] >= stamp_t'(FIRST_STAMP));
      end
    end
  end

  // Spare tokens held equal those in the spare tree, and every released entry
  // not yet popped has one token
  always_comb begin
    int held;
    int tokens;
    ok_spare = 1'b1;
    ok_tokens = 1'b1;
    for (int v = 0; v < VENUES; v++) begin
      held = 0;
      tokens = 0;
      for (int n = 1; n <= NODES; n++) begin
        held += int'(spare_valid[n] && spare_head[n].venue == venue_t'(v));
        held += int'(spare_full[n] && spare_tail[n].venue == venue_t'(v));
        tokens += int'(credit_valid[n] && credit_head[n].venue == venue_t'(v));
        tokens += int'(credit_full[n] && credit_tail[n].venue == venue_t'(v));
      end
      ok_spare &= int'(spare_held[v]) == held;
      ok_tokens &= int'(released_count[v]) == tokens + held;
    end
  end

  // Every unreleased entry accepted within its venue's conforming run is no
  // earlier than every token on its path, and later than every token the
  // venue released within the run
  always_comb begin
    logic [SLOT_W-1:0] index;
    token_t entry;
    int leaf;
    ok_candidates = 1'b1;
    for (int v = 0; v < VENUES; v++) begin
      leaf = VENUES + v;
      for (int i = 0; i < RESERVED; i++) begin
        index = release_pointer[v][SLOT_W-1:0] + SLOT_W'(i);
        entry.key = slot_stamp[v][index];
        entry.venue = venue_t'(v);
        if (POINTER_W'(i) < unreleased_count[v] && !slot_refilled[v][index] && entry.key >= conform_since[v]) begin
          for (int n = 1; n <= NODES; n++) begin
            if (credit_valid[n] && credit_head[n].venue == venue_t'(v) && credit_head[n].key >= conform_since[v]) begin
              ok_candidates &= credit_head[n].key < entry.key;
            end
            if (credit_full[n] && credit_tail[n].venue == venue_t'(v) && credit_tail[n].key >= conform_since[v]) begin
              ok_candidates &= credit_tail[n].key < entry.key;
            end
            if (n == leaf || above(n, leaf)) begin
              ok_candidates &= !credit_valid[n] || token_not_after(credit_head[n], entry);
              ok_candidates &= !credit_full[n] || token_not_after(credit_tail[n], entry);
            end
          end
        end
      end
    end
  end

  // The watched token sits where it is followed, and every token ahead of it
  // is no later
  always_comb begin
    int leaf;
    ok_watch = 1'b1;
    leaf = VENUES + 32'(watch_venue);
    if (watching) begin
      ok_watch &= watch_node != '0 && (32'(watch_node) == leaf || above(32'(watch_node), leaf));
      if (watch_slot) begin
        ok_watch &= credit_full[watch_node] && credit_tail[watch_node] == watch_token;
        ok_watch &= token_not_after(credit_head[watch_node], watch_token);
      end else begin
        ok_watch &= credit_valid[watch_node] && credit_head[watch_node] == watch_token;
      end
      for (int n = 1; n <= NODES; n++) begin
        if (above(n, 32'(watch_node))) begin
          ok_watch &= !credit_valid[n] || token_not_after(credit_head[n], watch_token);
          ok_watch &= !credit_full[n] || token_not_after(credit_tail[n], watch_token);
        end
      end
    end
  end

  // A venue's credit counters match its tokens, and the grants left until
  // its newest token released on time has gone never exceed them. Its spare
  // tokens may wait in the spare tree meanwhile, but none is granted.
  logic ok_counters;

  always_comb begin
    int count;
    ok_counters = 1'b1;
    for (int v = 0; v < VENUES; v++) begin
      count = 0;
      for (int n = 1; n <= NODES; n++) begin
        count += int'(credit_valid[n] && credit_head[n].venue == venue_t'(v));
        count += int'(credit_full[n] && credit_tail[n].venue == venue_t'(v));
      end
      ok_counters &= int'(credit_held[v]) == count;
      ok_counters &= on_time_left[v] <= credit_held[v];
      ok_counters &= !(dut.spare_granted[v] && on_time_left[v] != '0);
    end
  end

  // The credit token j places from the front of its venue stands, while the
  // venue's newest token released on time is at j or behind it, for the entry
  // j places from the venue's queue head, with its tag, and with its stamp
  // when released on time. Every token behind that newest one was released
  // late, and no late token is conforming. A conforming entry has such a
  // token, and so has the watched entry, which is the watched token's.
  logic ok_entries;

  always_comb begin
    int rank;
    int v;
    logic present;
    token_t entry_token;
    logic entry_tag;
    logic entry_late;
    logic token_tag;
    logic [SLOT_W-1:0] index;
    ok_entries = 1'b1;
    for (int n = 1; n <= NODES; n++) begin
      for (int t = 0; t < 2; t++) begin
        present = (t == 0) ? credit_valid[n] : credit_full[n];
        entry_token = (t == 0) ? credit_head[n] : credit_tail[n];
        entry_tag = (t == 0) ? tag_head[n][ENTRY_TAG] : tag_tail[n][ENTRY_TAG];
        entry_late = (t == 0) ? tag_head[n][LATE_TAG] : tag_tail[n][LATE_TAG];
        token_tag = (t == 0) ? tag_head[n][TOKEN_TAG] : tag_tail[n][TOKEN_TAG];
        ok_entries &= !present || ((token_tag || !entry_tag) && !(token_tag && entry_late));
        v = int'(entry_token.venue[1:0]);
        rank = int'(t == 1 && credit_head[n].venue == entry_token.venue);
        for (int m = 1; m <= NODES; m++) begin
          if (above(m, n)) begin
            rank += int'(credit_valid[m] && credit_head[m].venue == entry_token.venue);
            rank += int'(credit_full[m] && credit_tail[m].venue == entry_token.venue);
          end
        end
        if (present && rank < int'(on_time_left[v])) begin
          index = pop_pointer[v][SLOT_W-1:0] + SLOT_W'(rank);
          ok_entries &= (entry_late || entry_token.key == slot_stamp[v][index]) &&
              entry_tag == slot_covered[v][index];
        end
        ok_entries &= !present || (rank >= int'(on_time_left[v])) == entry_late ||
            rank + 1 < int'(on_time_left[v]);
      end
    end
    for (int u = 0; u < VENUES; u++) begin
      for (int k = 0; k < RESERVED; k++) begin
        index = pop_pointer[u][SLOT_W-1:0] + SLOT_W'(k);
        if (POINTER_W'(k) < released_count[u] && slot_covered[u][index]) begin
          ok_entries &= k < int'(on_time_left[u]);
        end
      end
    end
    ok_entries &= watch_entry == watching;
    if (watching) begin
      rank = int'(watch_slot && credit_head[watch_node].venue == venue_t'(watch_venue));
      for (int m = 1; m <= NODES; m++) begin
        if (above(m, 32'(watch_node))) begin
          rank += int'(credit_valid[m] && credit_head[m].venue == venue_t'(watch_venue));
          rank += int'(credit_full[m] && credit_tail[m].venue == venue_t'(watch_venue));
        end
      end
      ok_entries &= rank < int'(on_time_left[watch_venue]);
      ok_entries &= POINTER_W'(watch_entry_pointer - pop_pointer[watch_venue]) == POINTER_W'(rank);
    end
  end

  always_comb begin
    if (`CHECK_INVARIANTS && rst_n) begin
      a_counters : assert (ok_counters);
      a_entries : assert (ok_entries);
      a_time : assert (ok_time);
      a_fifos : assert (ok_fifos);
      a_nodes : assert (ok_nodes);
      a_keys_past : assert (ok_keys_past);
      a_floor_past : assert (ok_floor_past);
      a_floors : assert (ok_floors);
      a_heap : assert (ok_heap);
      a_pointers : assert (ok_pointers);
      a_candidate_registers : assert (ok_candidate_registers);
      a_stamps : assert (ok_stamps);
      a_spare : assert (ok_spare);
      a_tokens : assert (ok_tokens);
      a_candidates : assert (ok_candidates);
      a_watch : assert (ok_watch);
    end
  end

  // Latency from acceptance to the grant stage
  localparam int WORK_LATENCY = RELEASE_DELAY + 1 + LEVELS;

  logic live_slot;
  logic [VENUES-1:0] holding;
  logic [VENUES-1:0] waited;
  stamp_t oldest_stamp[VENUES];
  stamp_t pop_age;

  assign live_slot = dut.slot && !walk_bus.sweep_take;

  // Find each venue's oldest stored entry, on the overflow path included
  // An entry's stamp is the time of its acceptance.
  always_comb begin
    for (int v = 0; v < VENUES; v++) begin
      holding[v] = stored_count[v] != '0 || flight_valid[v] || spill_count[v] != '0;
      if (stored_count[v] != '0) begin
        oldest_stamp[v] = slot_stamp[v][pop_pointer[v][SLOT_W-1:0]];
      end else if (flight_valid[v]) begin
        oldest_stamp[v] = flight_stamp[v];
      end else begin
        oldest_stamp[v] = spill_stamp[v][0];
      end
      waited[v] = holding[v] && oldest_stamp[v] <= time_ns && time_ns - oldest_stamp[v] >= 64'(WORK_LATENCY);
    end
  end

  assign pop_age = time_ns - pop_token.key;

  // Work conservation: no live slot idle while an old entry is stored
  always_comb begin
    if (`CHECK_WORK && rst_n && live_slot && waited != '0) begin
      a_work : assert (queue_bus.pop_valid);
    end
  end

  // Reachability of the checked cases
  logic later_waiting;

  always_comb begin
    later_waiting = 1'b0;
    for (int n = 2; n <= NODES; n++) begin
      later_waiting |= credit_valid[n] && tag_head[n][ENTRY_TAG] && token_before(watch_token, credit_head[n]) &&
          credit_head[n].venue != venue_t'(watch_venue);
    end
  end

  always_ff @(posedge clk) begin
    if (`CHECK_COVER && rst_n) begin
      c_order_passed : cover (watching && credit_pop[1] && !watch_granted && tag_head[1][ENTRY_TAG] &&
          credit_head[1].venue != venue_t'(watch_venue));
      c_order_later : cover (watch_granted && later_waiting);
      c_spare_grant : cover (watching && queue_bus.pop_valid && !dut.credit_root_valid);
      c_refilled_release : cover (queue_bus.release_take[0] && through_pool[0][SLOT_W'(release_pointer[0])] &&
          !overflow_busy[0]);
      c_spare_refused : cover (dut.spare_root_valid && !dut.spare_root_ready);
      c_work_on_time : cover (live_slot && queue_bus.pop_valid && pop_age == 64'(WORK_LATENCY));
      c_work_waited : cover (live_slot && queue_bus.pop_valid && pop_age > 64'(WORK_LATENCY));
    end
  end

endmodule
