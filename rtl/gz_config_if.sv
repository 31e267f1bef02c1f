// Active configuration interface

interface gz_config_if;
  import gz_pkg::*;

  config_t active;
  epoch_t epoch;
  venue_mask_t halt;
  logic commit;
  venue_mask_t resync;

  modport csr(output active, output epoch, output halt, output commit, output resync);
  modport user(input active, input epoch, input halt, input commit, input resync);
endinterface
