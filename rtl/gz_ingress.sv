// Venue ingress

module gz_ingress #(
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES,
    parameter int NUM_SYMBOLS = gz_pkg::NUM_SYMBOLS,
    parameter int RESERVED_DEPTH = gz_pkg::RESERVED_DEPTH,
    parameter int POOL_DEPTH = gz_pkg::POOL_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic [gz_pkg::TIME_W-1:0] time_ns,
    input logic [NUM_VENUES-1:0] venue_tvalid,
    output logic [NUM_VENUES-1:0] venue_tready,
    input logic [NUM_VENUES-1:0][gz_pkg::RECORD_W-1:0] venue_tdata,
    gz_config_if.user config_bus,
    gz_state_if.user state,
    gz_queue_if.ingress queue,
    gz_event_if.ingress events
);
  import gz_pkg::entry_t;
  import gz_pkg::stamp_t;

  localparam int VENUE_INDEX_W = (NUM_VENUES > 1) ? $clog2(NUM_VENUES) : 1;
  localparam int POOL_COUNT_W = $clog2(POOL_DEPTH + 1);

  // Capture stamp, shared by every venue
  stamp_t capture_stamp;

  // Lane to storage
  logic [NUM_VENUES-1:0] handshake;
  logic [NUM_VENUES-1:0] room;
  logic [NUM_VENUES-1:0] room_for_two;
  logic [NUM_VENUES-1:0] refill_room;
  logic [NUM_VENUES-1:0] write_valid;
  entry_t [NUM_VENUES-1:0] write_entry;
  logic [NUM_VENUES-1:0] spill_valid;
  logic [NUM_VENUES-1:0] spill_request;
  logic [NUM_VENUES-1:0] spill_move;
  entry_t [NUM_VENUES-1:0] spill_entry;
  logic [NUM_VENUES-1:0] spill_grant;
  logic [NUM_VENUES-1:0][POOL_COUNT_W-1:0] pool_count;
  logic [NUM_VENUES-1:0] pool_empty;
  logic [NUM_VENUES-1:0] overflow_busy;
  logic [NUM_VENUES-1:0] release_refilled;
  logic [NUM_VENUES-1:0] pop;

  // Pool and spill registers to reserved queues
  logic [NUM_VENUES-1:0] refill_grant;
  logic land_valid;
  logic [VENUE_INDEX_W-1:0] land_venue;
  entry_t land_entry;
  logic [NUM_VENUES-1:0] pool_landing;
  logic [NUM_VENUES-1:0] reserve;
  logic [NUM_VENUES-1:0] landing;
  entry_t [NUM_VENUES-1:0] landing_entry;

  // Heads
  entry_t [NUM_VENUES-1:0] head_entry;

  // Open the ports
  // TREADY is gated by rst_n directly so that no beat is taken in the first
  // cycle of a reset, before the flops behind init_done have cleared.
  assign venue_tready = {NUM_VENUES{rst_n && state.init_done}};
  assign handshake = venue_tvalid & venue_tready;

  // Stamp accepted beats
  always_ff @(posedge clk) begin
    capture_stamp <= time_ns;
  end

  // Decode pops
  always_comb begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      pop[v] = queue.pop_valid && (queue.pop_venue == VENUE_INDEX_W'(v));
    end
  end

  // Venue lanes and reserved queues
  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_venue
    gz_ingress_lane #(
        .NUM_SYMBOLS(NUM_SYMBOLS),
        .POOL_DEPTH (POOL_DEPTH)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .handshake(handshake[v]),
        .record(venue_tdata[v]),
        .capture_stamp(capture_stamp),
        .resync(config_bus.resync[v]),
        .pool_limit(config_bus.active.pool_limit[v]),
        .room(room[v]),
        .room_for_two(room_for_two[v]),
        .write_valid(write_valid[v]),
        .write_entry(write_entry[v]),
        .spill_valid(spill_valid[v]),
        .spill_move(spill_move[v]),
        .spill_entry(spill_entry[v]),
        .spill_grant(spill_grant[v]),
        .pool_count(pool_count[v]),
        .pool_empty(pool_empty[v]),
        .overflow_busy(overflow_busy[v]),
        .pop(pop[v]),
        .accepted(events.accepted[v]),
        .rejected(events.rejected[v]),
        .dropped(events.dropped[v]),
        .gap(events.gap[v]),
        .alive(events.alive[v]),
        .resynced(events.resynced[v]),
        .depth(events.depth[v])
    );

    // Land a moved spill register like a refill
    // A move reserves its slot and lands in one cycle. It needs no refill
    // in flight, so it never meets a refill or a landing of its venue. The
    // pool landing picks the data, which keeps the 192 loads of that select
    // off spill_move and so off the spill request.
    assign pool_landing[v] = land_valid && (land_venue == VENUE_INDEX_W'(v));
    assign reserve[v] = refill_grant[v] || spill_move[v];
    assign landing[v] = pool_landing[v] || spill_move[v];
    assign landing_entry[v] = pool_landing[v] ? land_entry : spill_entry[v];

    gz_ingress_reserved #(
        .RESERVED_DEPTH(RESERVED_DEPTH)
    ) u_reserved (
        .clk(clk),
        .rst_n(rst_n),
        .write_valid(write_valid[v]),
        .write_entry(write_entry[v]),
        .refill_reserve(reserve[v]),
        .land_valid(landing[v]),
        .land_entry(landing_entry[v]),
        .room(room[v]),
        .room_for_two(room_for_two[v]),
        .refill_room(refill_room[v]),
        .release_take(queue.release_take[v]),
        .unreleased(queue.unreleased[v]),
        .release_count(queue.release_count[v]),
        .release_stamp(queue.release_stamp[v]),
        .release_refilled(release_refilled[v]),
        .pop(pop[v]),
        .head_entry(head_entry[v])
    );
  end

  // Key refilled entries late
  // A refilled candidate keeps its venue backlogged after the overflow path
  // has emptied, so the sequencer never keys it by its old stamp.
  assign queue.backlogged = overflow_busy | release_refilled;

  // Shared pool
  // A spill register that moves to its reserved queue asks for no pool entry.
  assign spill_request = spill_valid & ~spill_move;

  gz_pool #(
      .NUM_VENUES(NUM_VENUES),
      .POOL_DEPTH(POOL_DEPTH)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .spill_valid(spill_request),
      .spill_entry(spill_entry),
      .spill_grant(spill_grant),
      .refill_room(refill_room),
      .pop_valid(queue.pop_valid),
      .pop_venue(queue.pop_venue),
      .refill_grant(refill_grant),
      .land_valid(land_valid),
      .land_venue(land_venue),
      .land_entry(land_entry),
      .pool_count(pool_count),
      .pool_empty(pool_empty)
  );

  // Register the popped head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue.head_valid <= 1'b0;
    end else begin
      queue.head_valid <= queue.pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (queue.pop_valid) begin
      queue.head_venue <= queue.pop_venue;
      queue.head <= head_entry[queue.pop_venue];
    end
  end

endmodule
