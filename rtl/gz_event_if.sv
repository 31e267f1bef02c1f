// Per-venue ingress events

interface gz_event_if;
  import gz_pkg::*;

  venue_mask_t accepted;
  venue_mask_t rejected;
  venue_mask_t dropped;
  venue_mask_t gap;
  venue_mask_t alive;
  venue_mask_t resynced;
  logic [NUM_VENUES-1:0][DEPTH_W-1:0] depth;

  modport ingress(
      output accepted,
      output rejected,
      output dropped,
      output gap,
      output alive,
      output resynced,
      output depth
  );

  modport user(
      input accepted,
      input rejected,
      input dropped,
      input gap,
      input alive,
      input resynced,
      input depth
  );
endinterface
