// Work conservation at the top level

module gz_work_top_chk #(
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES
) (
    input logic clk,
    input logic rst_n,
    input logic [gz_pkg::TIME_W-1:0] time_ns,
    input logic [NUM_VENUES-1:0] venue_tvalid,
    input logic [NUM_VENUES-1:0] venue_tready,
    input logic live_slot,
    input logic grant,
    input gz_pkg::venue_t grant_venue
);

  // A lane places a beat two cycles after its port handshake
  localparam int STORE_DELAY = 2;

  logic [NUM_VENUES-1:0] stored;
  logic [STORE_DELAY-1:0][NUM_VENUES-1:0] handshake_delay;

  // Take the records that a lane stored, leaving out rejects, heartbeats and drops
  for (genvar venue = 0; venue < NUM_VENUES; venue++) begin : g_lane
    assign stored[venue] = u_ingress.g_venue[venue].u_lane.stored;
  end

  // Delay the port handshakes to the placement stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handshake_delay <= '0;
    end else begin
      handshake_delay[0] <= venue_tvalid & venue_tready;
      for (int stage = 1; stage < STORE_DELAY; stage++) begin
        handshake_delay[stage] <= handshake_delay[stage-1];
      end
    end
  end

  a_stored_after_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) (stored & ~handshake_delay[STORE_DELAY-1]) == '0)
  else $error("a lane stored a record %0d cycles after no handshake", STORE_DELAY);

  gz_work_chk #(
      .NUM_VENUES(NUM_VENUES),
      .TREE_LEVELS($clog2(NUM_VENUES)),
      .STORE_DELAY(STORE_DELAY)
  ) u_work_chk (
      .clk(clk),
      .rst_n(rst_n),
      .enable(1'b1),
      .time_ns(time_ns),
      .stored(stored),
      .live_slot(live_slot),
      .grant(grant),
      .grant_venue(grant_venue)
  );

endmodule

bind gz_nbbo_top gz_work_top_chk u_work_top_chk (
    .clk(clk),
    .rst_n(rst_n),
    .time_ns(time_ns),
    .venue_tvalid(venue_tvalid),
    .venue_tready(venue_tready),
    .live_slot(u_sequencer.slot && !walk_bus.sweep_take),
    .grant(queue_bus.pop_valid),
    .grant_venue(queue_bus.pop_venue)
);
