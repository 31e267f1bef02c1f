// Venue state, init and sweep walker

module gz_venue_state #(
    parameter int NUM_VENUES  = gz_pkg::NUM_VENUES,
    parameter int NUM_SYMBOLS = gz_pkg::NUM_SYMBOLS
) (
    input logic clk,
    input logic rst_n,
    input logic [gz_pkg::TIME_W-1:0] time_ns,
    gz_config_if.user config_bus,
    gz_event_if.user events,
    gz_walk_if.walker walk,
    gz_state_if.source state
);

  import gz_pkg::TIME_W;
  import gz_pkg::STALE_TIMEOUT_W;
  import gz_pkg::stamp_t;
  import gz_pkg::symbol_t;
  import gz_pkg::venue_mask_t;

  localparam int HALF_W = TIME_W / 2;
  localparam int LEFT_W = $clog2(NUM_SYMBOLS + 1);
  localparam symbol_t LAST_SYMBOL = symbol_t'(NUM_SYMBOLS - 1);
  localparam logic [LEFT_W-1:0] FULL_SWEEP = LEFT_W'(NUM_SYMBOLS);
  localparam logic [LEFT_W-1:0] LAST_LEFT = LEFT_W'(1);

  localparam int ALIVE_DELAY = gz_pkg::ALIVE_DELAY;

  typedef logic [HALF_W-1:0] half_t;

  // Init walker
  logic init_active;
  symbol_t init_symbol;
  logic init_last;
  logic init_done;

  // Liveness
  stamp_t [ALIVE_DELAY-1:0] time_history;
  stamp_t alive_stamp;
  stamp_t [NUM_VENUES-1:0] liveness;

  // Staleness pipeline
  half_t [NUM_VENUES-1:0] low_age;
  logic [NUM_VENUES-1:0] low_borrow;
  half_t [NUM_VENUES-1:0] high_age;
  logic [STALE_TIMEOUT_W-1:0] timeout;
  logic stale_armed;
  venue_mask_t over;
  venue_mask_t stale;

  // Effective mask and sweep
  venue_mask_t effective_mask;
  venue_mask_t previous_mask;
  logic sweep_start;
  logic sweep_take;
  logic sweep_active;
  symbol_t sweep_symbol;
  logic [LEFT_W-1:0] sweep_left;

  // Walk the init ops
  assign init_last = walk.init_take && init_active && (init_symbol == LAST_SYMBOL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_symbol <= '0;
      init_done   <= 1'b0;
    end else if (walk.init_take && init_active) begin
      init_symbol <= init_last ? '0 : init_symbol + 1'b1;
      if (init_last) begin
        init_active <= 1'b0;
        init_done   <= 1'b1;
      end
    end
  end

  // Rebuild the stamp of the record behind an alive pulse
  // The ingress reports liveness a fixed number of cycles after the
  // handshake, so time_ns delayed by that count equals the record's stamp.
  always_ff @(posedge clk) begin
    time_history[0] <= time_ns;
    for (int k = 1; k < ALIVE_DELAY; k++) begin
      time_history[k] <= time_history[k-1];
    end
  end

  assign alive_stamp = time_history[ALIVE_DELAY-1];

  // Refresh liveness
  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      if (init_last) begin
        liveness[v] <= time_ns;
      end else if (events.alive[v]) begin
        liveness[v] <= alive_stamp;
      end
    end
  end

  // Subtract each half of the age
  // The registered copy of time_ns is used, because the port arrives late in
  // the cycle and a 32-bit subtract does not fit behind its input delay.
  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      {low_borrow[v], low_age[v]} <= {1'b0, time_history[0][HALF_W-1:0]} - {1'b0, liveness[v][HALF_W-1:0]};
      high_age[v] <= time_history[0][TIME_W-1:HALF_W] - liveness[v][TIME_W-1:HALF_W];
    end
    timeout <= config_bus.active.stale_timeout;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_armed <= 1'b0;
    end else begin
      stale_armed <= init_done && (config_bus.active.stale_timeout != '0);
    end
  end

  // Compare the age with the timeout
  // A nonzero upper half after the borrow means an age of at least 2^32,
  // which is above any timeout. The borrow is folded into the zero test so
  // that no subtract sits in front of the compare.
  always_comb begin
    over = '0;
    for (int v = 0; v < NUM_VENUES; v++) begin
      over[v] = (high_age[v] != half_t'(low_borrow[v])) || (low_age[v] > half_t'(timeout));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= '0;
    end else begin
      stale <= stale_armed ? over : '0;
    end
  end

  // Form the effective mask
  assign effective_mask = config_bus.active.venue_mask & ~config_bus.halt & ~stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_mask <= '0;
    end else begin
      previous_mask <= effective_mask;
    end
  end

  // Start or restart a sweep
  // A take in the start cycle counts toward the earlier sweep, so a full
  // NUM_SYMBOLS ops follow every start.
  assign sweep_start = init_done && (config_bus.commit || (effective_mask != previous_mask));
  assign sweep_take  = walk.sweep_take && sweep_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_active <= 1'b0;
      sweep_symbol <= '0;
      sweep_left   <= '0;
    end else begin
      if (sweep_take) begin
        sweep_symbol <= (sweep_symbol == LAST_SYMBOL) ? '0 : sweep_symbol + 1'b1;
      end
      if (sweep_start) begin
        sweep_active <= 1'b1;
        sweep_left   <= FULL_SWEEP;
      end else if (sweep_take) begin
        sweep_left <= sweep_left - 1'b1;
        if (sweep_left == LAST_LEFT) begin
          sweep_active <= 1'b0;
        end
      end
    end
  end

  // Drive the walker and state
  assign walk.init_active = init_active;
  assign walk.init_symbol = init_symbol;
  assign walk.sweep_active = sweep_active;
  assign walk.sweep_symbol = sweep_symbol;
  assign walk.effective_mask = effective_mask;

  assign state.init_done = init_done;
  assign state.sweep_active = sweep_active;
  assign state.stale = stale;

endmodule
