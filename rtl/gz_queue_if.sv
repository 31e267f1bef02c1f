// Ingress to sequencer queue interface

interface gz_queue_if #(
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES
);
  import gz_pkg::*;

  // Release candidates, one per venue
  logic [NUM_VENUES-1:0] unreleased;
  logic [NUM_VENUES-1:0][RELEASE_COUNT_W-1:0] release_count;
  stamp_t [NUM_VENUES-1:0] release_stamp;
  logic [NUM_VENUES-1:0] backlogged;
  logic [NUM_VENUES-1:0] release_take;

  // Head pop on grant
  logic pop_valid;
  venue_t pop_venue;

  // Popped entry, one cycle after the pop
  logic head_valid;
  venue_t head_venue;
  entry_t head;

  modport ingress(
      output unreleased,
      output release_count,
      output release_stamp,
      output backlogged,
      input release_take,
      input pop_valid,
      input pop_venue,
      output head_valid,
      output head_venue,
      output head
  );

  modport sequencer(
      input unreleased,
      input release_count,
      input release_stamp,
      input backlogged,
      output release_take,
      output pop_valid,
      output pop_venue,
      input head_valid,
      input head_venue,
      input head
  );

  modport monitor(
      input unreleased,
      input release_count,
      input release_stamp,
      input backlogged,
      input release_take,
      input pop_valid,
      input pop_venue,
      input head_valid,
      input head_venue,
      input head
  );
endinterface
