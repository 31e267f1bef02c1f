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

  localparam int PART_W = TIME_W / 4;
  localparam int PARTS = 4;
  localparam int LEFT_W = $clog2(NUM_SYMBOLS + 1);
  localparam symbol_t LAST_SYMBOL = symbol_t'(NUM_SYMBOLS - 1);
  localparam logic [LEFT_W-1:0] FULL_SWEEP = LEFT_W'(NUM_SYMBOLS);
  localparam logic [LEFT_W-1:0] LAST_LEFT = LEFT_W'(1);

  localparam int ALIVE_DELAY = gz_pkg::ALIVE_DELAY;

  typedef logic [PART_W-1:0] part_t;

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
  part_t [NUM_VENUES-1:0][PARTS-1:0] age_part;
  logic [NUM_VENUES-1:0][PARTS-1:0] age_borrow;
  part_t timeout_low;
  part_t timeout_high;
  logic [PART_W:0] timeout_high_next;
  logic [NUM_VENUES-1:0] third_borrow;
  logic [NUM_VENUES-1:0] fourth_borrow;
  logic [NUM_VENUES-1:0] upper_nonzero;
  logic [NUM_VENUES-1:0] second_greater;
  logic [NUM_VENUES-1:0] second_equal;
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

  // Subtract the age in 16-bit parts
  // Each part is subtracted on its own and the borrows between parts are
  // resolved in the compare stage. A 32-bit subtract does not fit behind the
  // registered time, which synthesis merges with the ingress stamp and which
  // therefore has a large fan-out.
  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      for (int p = 0; p < PARTS; p++) begin
        {age_borrow[v][p], age_part[v][p]} <=
            {1'b0, time_history[0][p*PART_W+:PART_W]} - {1'b0, liveness[v][p*PART_W+:PART_W]};
      end
    end
    timeout_low <= config_bus.active.stale_timeout[PART_W-1:0];
    timeout_high <= config_bus.active.stale_timeout[STALE_TIMEOUT_W-1:PART_W];
    timeout_high_next <= {1'b0, config_bus.active.stale_timeout[STALE_TIMEOUT_W-1:PART_W]} + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_armed <= 1'b0;
    end else begin
      stale_armed <= init_done && (config_bus.active.stale_timeout != '0);
    end
  end

  // Compare the age with the timeout
  // The age is above the timeout when its upper 32 bits are nonzero, or when
  // its lower 32 bits are above the timeout. The second part of the age is one
  // less than its stored value when the first part borrowed, so it is then
  // compared with the timeout's upper half plus one. A stored zero then stands
  // for 0xFFFF, which only an upper half of 0xFFFF (the carry of the plus one)
  // does not exceed.
  always_comb begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      third_borrow[v] = age_borrow[v][1] || (age_borrow[v][0] && (age_part[v][1] == '0));
      fourth_borrow[v] = age_borrow[v][2] || (third_borrow[v] && (age_part[v][2] == '0));
      upper_nonzero[v] = (age_part[v][2] != part_t'(third_borrow[v])) ||
          (age_part[v][3] != part_t'(fourth_borrow[v]));
      if (!age_borrow[v][0]) begin
        second_greater[v] = (age_part[v][1] > timeout_high);
        second_equal[v]   = (age_part[v][1] == timeout_high);
      end else if (age_part[v][1] == '0) begin
        second_greater[v] = !timeout_high_next[PART_W];
        second_equal[v]   = timeout_high_next[PART_W];
      end else begin
        second_greater[v] = ({1'b0, age_part[v][1]} > timeout_high_next);
        second_equal[v]   = ({1'b0, age_part[v][1]} == timeout_high_next);
      end
      over[v] = upper_nonzero[v] || second_greater[v] ||
          (second_equal[v] && (age_part[v][0] > timeout_low));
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
