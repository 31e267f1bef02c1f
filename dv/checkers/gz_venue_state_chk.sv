// Venue state and walker checker

module gz_venue_state_chk #(
    parameter int NUM_SYMBOLS = gz_pkg::NUM_SYMBOLS,
    localparam int LEFT_W = $clog2(NUM_SYMBOLS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Walker
    input logic init_active,
    input gz_pkg::symbol_t init_symbol,
    input logic init_take,
    input logic sweep_active,
    input gz_pkg::symbol_t sweep_symbol,
    input logic sweep_take,
    input gz_pkg::venue_mask_t effective_mask,

    // State and configuration
    input logic init_done,
    input gz_pkg::venue_mask_t stale,
    input gz_pkg::venue_mask_t venue_mask,
    input gz_pkg::venue_mask_t halt,

    // Internals
    input logic sweep_start,
    input logic [LEFT_W-1:0] sweep_left
);

  localparam gz_pkg::symbol_t LAST_SYMBOL = gz_pkg::symbol_t'(NUM_SYMBOLS - 1);
  localparam logic [LEFT_W-1:0] FULL_SWEEP = LEFT_W'(NUM_SYMBOLS);

  int unsigned failures;

  initial failures = 0;

  // Takes
  a_init_take_active :
  assert property (@(posedge clk) disable iff (!rst_n) init_take |-> init_active)
  else begin
    failures++;
    $error("init op taken while the init walker is idle");
  end

  a_sweep_take_active :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_take |-> sweep_active)
  else begin
    failures++;
    $error("sweep op taken while no sweep is active");
  end

  // Init walker
  a_init_or_done :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> init_active != init_done)
  else begin
    failures++;
    $error("init_active and init_done disagree");
  end

  a_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      init_done
  ) |-> init_done)
  else begin
    failures++;
    $error("init_done fell outside reset");
  end

  a_init_step :
  assert property (@(posedge clk) disable iff (!rst_n) init_take && init_symbol != LAST_SYMBOL
                   |=> init_active && init_symbol == $past(
      init_symbol
  ) + 1'b1)
  else begin
    failures++;
    $error("init walker did not advance by one symbol");
  end

  a_init_end :
  assert property (@(posedge clk) disable iff (!rst_n) init_take && init_symbol == LAST_SYMBOL
                   |=> init_done)
  else begin
    failures++;
    $error("init walker did not finish after the last symbol");
  end

  // Sweep walker
  a_no_sweep_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !sweep_active)
  else begin
    failures++;
    $error("sweep active during initialization");
  end

  a_sweep_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (sweep_active == (sweep_left != '0)) && (sweep_left <= FULL_SWEEP))
  else begin
    failures++;
    $error("sweep count out of range or out of step with sweep_active");
  end

  a_sweep_restart :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_start
                   |=> sweep_active && sweep_left == FULL_SWEEP)
  else begin
    failures++;
    $error("sweep start did not load a full sweep");
  end

  a_sweep_step :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_take |=> sweep_symbol == (($past(
      sweep_symbol
  ) == LAST_SYMBOL) ? '0 : $past(
      sweep_symbol
  ) + 1'b1))
  else begin
    failures++;
    $error("sweep walker did not advance by one symbol");
  end

  a_sweep_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      sweep_take
  ) |-> $stable(
      sweep_symbol
  ))
  else begin
    failures++;
    $error("sweep symbol moved without a take");
  end

  // Masks
  a_mask_subset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (effective_mask & ~(venue_mask & ~halt & ~stale)) == '0)
  else begin
    failures++;
    $error("effective mask holds a venue that is unconfigured, halted or stale");
  end

  a_fresh_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> stale == '0)
  else begin
    failures++;
    $error("venue stale before initialization finished");
  end

endmodule

bind gz_venue_state gz_venue_state_chk #(
    .NUM_SYMBOLS(NUM_SYMBOLS)
) u_venue_state_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_active(walk.init_active),
    .init_symbol(walk.init_symbol),
    .init_take(walk.init_take),
    .sweep_active(walk.sweep_active),
    .sweep_symbol(walk.sweep_symbol),
    .sweep_take(walk.sweep_take),
    .effective_mask(walk.effective_mask),
    .init_done(state.init_done),
    .stale(state.stale),
    .venue_mask(config_bus.active.venue_mask),
    .halt(config_bus.halt),
    .sweep_start(sweep_start),
    .sweep_left(sweep_left)
);
