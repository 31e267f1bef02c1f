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
`ifndef CHECK_KEYS
`define CHECK_KEYS `CHECK_ORDER
`endif

module seq_formal
  import gz_pkg::*;
#(
    parameter int RESERVED = 4,
    parameter bit FIXED_SETTINGS = 1'b0,
    parameter int TIME_BITS = TIME_W,
    parameter logic [3:0] FLOOD = 4'b0101,
    parameter int FIRST_STAMP = 1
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

  // The isolation check takes fixed settings: the flooding venues share the
  // whole 224 equally and every venue may hold as many credits as its queue
  localparam int FLOODING = int'(FLOOD[0]) + int'(FLOOD[1]) + int'(FLOOD[2]) + int'(FLOOD[3]);
  localparam logic [SHARE_W-1:0] FLOOD_SHARE = SHARE_W'(SHARE_TOTAL_MAX / FLOODING);
  localparam logic [VENUES-1:0][SHARE_W-1:0] FIXED_SHARE = {
    FLOOD[3] ? FLOOD_SHARE : '0,
    FLOOD[2] ? FLOOD_SHARE : '0,
    FLOOD[1] ? FLOOD_SHARE : '0,
    FLOOD[0] ? FLOOD_SHARE : '0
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
    assign refill_reserve[v] = FLOOD[v] && rst_n && refill_choice[v] && (spill_count[v] != '0) &&
        refill_room_q[v];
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
        refill_room_q[v] <= refill_room[v];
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

  // Conforming venues pay for every token
  always_comb begin
    if (rst_n) begin
      for (int v = 0; v < VENUES; v++) begin
        if (!FLOOD[v]) begin
          assume (!queue_bus.release_take[v] || dut.has_credit[v]);
        end
      end
    end
  end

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

  // Views of the leaves and reserved queues
  logic [2:0] spare_held[VENUES];
  token_t release_token[VENUES];
  logic [SLOT_W:0] release_pointer[VENUES];
  logic [SLOT_W:0] released_count[VENUES];

  for (genvar v = 0; v < VENUES; v++) begin : g_view
    assign spare_held[v] = dut.g_venue[v].u_leaf.spare_held;
    assign release_token[v] = dut.g_venue[v].u_leaf.token;
    assign release_pointer[v] = g_queue[v].u_reserved.release_pointer;
    assign released_count[v] = g_queue[v].u_reserved.release_pointer - g_queue[v].u_reserved.pop_pointer;
  end

  function automatic logic conforming(venue_t venue);
    return (venue < venue_t'(VENUES)) && !FLOOD[venue[1:0]];
  endfunction

  // Keying rule: a venue with entries on its overflow path or spare tokens
  // held, and an entry that came through the pool, take the later of the
  // stamp and the release time
  logic ok_key_rule;

  always_comb begin
    logic late;
    ok_key_rule = 1'b1;
    for (int v = 0; v < VENUES; v++) begin
      late = overflow_busy[v] || (spare_held[v] != '0) || through_pool[v][SLOT_W'(release_pointer[v])];
      if (queue_bus.release_take[v]) begin
        ok_key_rule &= release_token[v].venue == venue_t'(v) && release_token[v].key ==
            ((late && queue_bus.release_stamp[v] < release_time) ? release_time :
            queue_bus.release_stamp[v]);
      end
    end
  end

  always_comb begin
    if (`CHECK_KEYS && rst_n) begin
      a_key_rule : assert (ok_key_rule);
    end
  end

  // Order among conforming venues, from the popped heads
  logic order_seen;
  stamp_t order_stamp;
  venue_t order_venue;
  logic head_conforming;

  assign head_conforming = queue_bus.head_valid && conforming(queue_bus.head_venue);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_seen <= 1'b0;
    end else if (head_conforming) begin
      order_seen <= 1'b1;
    end
    if (head_conforming) begin
      order_stamp <= queue_bus.head.stamp;
      order_venue <= queue_bus.head_venue;
    end
  end

  always_ff @(posedge clk) begin
    if (`CHECK_ORDER && rst_n && head_conforming && order_seen) begin
      a_order : assert (queue_bus.head.stamp > order_stamp ||
          (queue_bus.head.stamp == order_stamp && queue_bus.head_venue > order_venue));
    end
  end

  // Isolation: other grants between a conforming release and its grant.
  // The environment picks one release to follow, so over all runs every
  // release is checked. A venue stops conforming for good once it is
  // backlogged or releases a spare token, as in the sequencer checker.
  localparam int COUNT_W = 5;

  logic [VENUES-1:0] conforming_now;
  logic [VENUES-1:0] conforming_next;
  logic grant_other;
  int nonconforming_count;
  int isolation_bound;
  logic watching;
  logic [1:0] watch_venue;
  logic [SLOT_W:0] watch_ahead;
  logic [COUNT_W-1:0] watch_count;
  logic watch_start;
  logic watch_granted;

  always_comb begin
    for (int v = 0; v < VENUES; v++) begin
      conforming_next[v] = conforming_now[v] && !queue_bus.backlogged[v] && spare_held[v] == '0 &&
          !(queue_bus.release_take[v] && !dut.pay[v]);
    end
    nonconforming_count = 0;
    for (int v = 0; v < VENUES; v++) begin
      nonconforming_count += int'(!conforming_next[v]);
    end
  end

  assign grant_other = queue_bus.pop_valid &&
      (!dut.credit_root_valid || !conforming_next[queue_bus.pop_venue[1:0]]);
  assign isolation_bound = (LEVELS + 2) + (2 * LEVELS + 2) * nonconforming_count;

  // Follow the picked release up to its grant
  assign watch_start = !watching && watch_choice && queue_bus.release_take[watch_venue_choice];
  assign watch_granted = watching && popped[watch_venue] && watch_ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      conforming_now <= '1;
      watching <= 1'b0;
    end else begin
      conforming_now <= conforming_next;
      if (watch_start) begin
        watching <= 1'b1;
        watch_venue <= watch_venue_choice;
        watch_ahead <= released_count[watch_venue_choice] - (SLOT_W + 1)'(popped[watch_venue_choice]);
        watch_count <= COUNT_W'(grant_other);
      end else if (watching) begin
        if (popped[watch_venue]) begin
          watching <= watch_ahead != '0;
          watch_ahead <= watch_ahead - 1'b1;
        end
        // Hold the count at its top, which lies past every bound
        if (grant_other && watch_count != '1) begin
          watch_count <= watch_count + 1'b1;
        end
      end
    end
  end

  // Check in the cycle of the grant itself, a step before a clocked check
  always_comb begin
    if (`CHECK_ISOLATION && rst_n && watch_granted && dut.credit_root_pop && conforming_next[watch_venue]) begin
      a_isolation : assert (int'(watch_count) <= isolation_bound);
    end
  end

  // Pops only take released entries
  always_ff @(posedge clk) begin
    if ((`CHECK_ORDER || `CHECK_ISOLATION) && rst_n && queue_bus.pop_valid) begin
      a_pop_released : assert (queue_bus.pop_venue < venue_t'(VENUES) &&
          released_count[queue_bus.pop_venue[1:0]] != '0);
    end
  end

  // Work conservation
  always_ff @(posedge clk) begin
    if (`CHECK_WORK && rst_n && dut.slot && !walk_bus.sweep_take && (dut.credit_root_valid || dut.spare_root_valid)) begin
      a_work : assert (queue_bus.pop_valid);
    end
  end

  // Reachability of the checked cases
  always_ff @(posedge clk) begin
    if (`CHECK_COVER && rst_n) begin
      c_conforming_pair : cover (head_conforming && order_seen && queue_bus.head_venue != order_venue);
      c_isolation_wait : cover (watch_granted && watch_venue == 2'd1 && dut.credit_root_pop && watch_count >= 5'd3);
      c_spare_grant : cover (queue_bus.pop_valid && !dut.credit_root_valid);
      c_refilled_release : cover (queue_bus.release_take[0] && through_pool[0][SLOT_W'(release_pointer[0])] &&
          !overflow_busy[0]);
    end
  end

endmodule
