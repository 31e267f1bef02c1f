// Issue stage and slot use

module gz_issue #(
    parameter  int EGRESS_DEPTH  = gz_pkg::EGRESS_DEPTH,
    localparam int OUTSTANDING_W = $clog2(gz_pkg::EGRESS_DEPTH + 2) + 1
) (
    input logic clk,
    input logic rst_n,

    // Settings attached to every op
    input gz_pkg::tie_rule_e tie_rule,
    input gz_pkg::rank_t [gz_pkg::NUM_VENUES-1:0] rank,
    input gz_pkg::epoch_t epoch,
    input gz_pkg::venue_mask_t effective_mask,

    // Walker
    input  logic            init_active,
    input  gz_pkg::symbol_t init_symbol,
    output logic            init_take,
    input  logic            sweep_active,
    input  gz_pkg::symbol_t sweep_symbol,
    output logic            sweep_take,

    // Egress credit
    output logic       issue,
    input  logic [1:0] returned,

    // Tree roots
    input  logic           credit_root_valid,
    input  gz_pkg::venue_t credit_root_venue,
    output logic           credit_root_pop,
    input  logic           spare_root_valid,
    input  gz_pkg::venue_t spare_root_venue,
    output logic           spare_root_pop,

    // Slot and grant
    output logic           slot,
    output logic           grant,
    output gz_pkg::venue_t grant_venue,

    // Popped head
    input logic           head_valid,
    input gz_pkg::venue_t head_venue,
    input gz_pkg::entry_t head,

    // Op stream
    output logic        op_valid,
    output gz_pkg::op_t op
);


  logic [OUTSTANDING_W-1:0] outstanding;
  import gz_pkg::SWEEP_PERIOD;
  import gz_pkg::op_kind_e;
  import gz_pkg::OP_INIT;
  import gz_pkg::OP_SWEEP;
  import gz_pkg::OP_UPDATE;
  import gz_pkg::OP_CLEAR;
  import gz_pkg::symbol_t;
  import gz_pkg::column_t;

  localparam int CREDITS = EGRESS_DEPTH + 1;
  localparam int PHASE_W = $clog2(SWEEP_PERIOD);
  localparam logic [PHASE_W-1:0] SWEEP_PHASE = PHASE_W'(SWEEP_PERIOD - 1);
  localparam logic [PHASE_W-1:0] PHASE_STEP = PHASE_W'(1);
  localparam logic [OUTSTANDING_W-1:0] CREDIT_LIMIT = OUTSTANDING_W'(CREDITS);

  logic [PHASE_W-1:0] phase;
  logic sweep_slot;
  logic live_slot;

  logic chosen_valid;
  op_kind_e chosen_kind;
  symbol_t chosen_symbol;

  logic staged_valid;
  op_kind_e staged_kind;
  symbol_t staged_symbol;

  logic staged_live;
  column_t quote;

  // Decide the slot
  assign slot = !init_active && (outstanding < CREDIT_LIMIT);
  assign sweep_slot = slot && sweep_active && (phase == SWEEP_PHASE);
  assign live_slot = slot && !sweep_slot;

  // Grant the credit root first, then the spare root
  assign grant = live_slot && (credit_root_valid || spare_root_valid);
  assign credit_root_pop = grant && credit_root_valid;
  assign spare_root_pop = grant && !credit_root_valid;
  assign grant_venue = credit_root_valid ? credit_root_venue : spare_root_venue;

  assign init_take = init_active;
  assign sweep_take = sweep_slot;
  assign issue = sweep_slot || grant;

  // Choose the op kind of this cycle
  always_comb begin
    chosen_valid  = 1'b1;
    chosen_kind   = OP_UPDATE;
    chosen_symbol = sweep_symbol;
    if (init_active) begin
      chosen_kind   = OP_INIT;
      chosen_symbol = init_symbol;
    end else if (sweep_slot) begin
      chosen_kind = OP_SWEEP;
    end else begin
      chosen_valid = grant;
    end
  end

  // Count slots and egress credit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
      outstanding <= '0;
    end else begin
      if (slot) begin
        phase <= phase + PHASE_STEP;
      end
      outstanding <= outstanding + OUTSTANDING_W'(issue) - OUTSTANDING_W'(returned);
    end
  end

  // Stage while the head is read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_valid <= 1'b0;
      staged_kind  <= OP_INIT;
    end else begin
      staged_valid <= chosen_valid;
      staged_kind  <= chosen_kind;
    end
  end

  always_ff @(posedge clk) begin
    staged_symbol <= chosen_symbol;
  end

  // Form the op from the head the ingress returned
  assign staged_live = (staged_kind == OP_UPDATE);

  always_comb begin
    quote = '0;
    if (staged_live && !head.clear) begin
      quote.quote_time = head.stamp;
      quote.ask_size   = head.ask_size;
      quote.bid_size   = head.bid_size;
      quote.ask_price  = head.ask_price;
      quote.bid_price  = head.bid_price;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= staged_live ? head_valid : staged_valid;
    end
  end

  // Sample the settings as the op leaves, a cycle after its issue pulse, so an
  // op never carries settings older than the cycle it was counted in.
  always_ff @(posedge clk) begin
    op.settings.epoch <= epoch;
    op.settings.rank <= rank;
    op.settings.tie_rule <= tie_rule;
    op.settings.mask <= effective_mask;
    op.quote <= quote;
    if (staged_live) begin
      op.kind <= head.clear ? OP_CLEAR : OP_UPDATE;
      op.symbol <= head.symbol;
      op.venue <= head_venue;
      op.stamp <= head.stamp;
      op.gap <= head.gap;
    end else begin
      op.kind <= staged_kind;
      op.symbol <= staged_symbol;
      op.venue <= '0;
      op.stamp <= '0;
      op.gap <= 1'b0;
    end
  end

endmodule
