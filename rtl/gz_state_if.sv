// Venue state and walker status

interface gz_state_if;
  import gz_pkg::*;

  logic init_done;
  logic sweep_active;
  venue_mask_t stale;

  modport source(output init_done, output sweep_active, output stale);
  modport user(input init_done, input sweep_active, input stale);
endinterface
