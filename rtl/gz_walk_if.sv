// Init and sweep walker interface

interface gz_walk_if;
  import gz_pkg::*;

  logic init_active;
  symbol_t init_symbol;
  logic init_take;

  logic sweep_active;
  symbol_t sweep_symbol;
  logic sweep_take;

  venue_mask_t effective_mask;

  modport walker(
      output init_active,
      output init_symbol,
      input init_take,
      output sweep_active,
      output sweep_symbol,
      input sweep_take,
      output effective_mask
  );

  modport issue(
      input init_active,
      input init_symbol,
      output init_take,
      input sweep_active,
      input sweep_symbol,
      output sweep_take,
      input effective_mask
  );
endinterface
