// Sequencer checker

module gz_sequencer_chk #(
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES,
    parameter int RESERVED_DEPTH = gz_pkg::RESERVED_DEPTH,
    parameter int EGRESS_DEPTH = gz_pkg::EGRESS_DEPTH,
    parameter int TREE_LEVELS = 4,
    parameter int OUTSTANDING_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [gz_pkg::TIME_W-1:0] time_ns,

    // Leaves
    input logic [NUM_VENUES-1:0] unreleased,
    input logic [NUM_VENUES-1:0] backlogged,
    input logic [NUM_VENUES-1:0] release_take,
    input logic [NUM_VENUES-1:0] pay,
    input logic [NUM_VENUES-1:0] has_credit,

    // Roots and grant
    input logic credit_root_valid,
    input gz_pkg::venue_t credit_root_venue,
    input logic spare_root_valid,
    input gz_pkg::venue_t spare_root_venue,
    input logic slot,
    input logic grant,
    input gz_pkg::venue_t grant_venue,
    input logic head_valid,
    input gz_pkg::venue_t head_venue,
    input gz_pkg::stamp_t head_stamp,

    // Egress credit
    input logic issue,
    input logic [OUTSTANDING_W-1:0] outstanding,
    input logic [1:0] returned,

    // Walker
    input logic init_active,
    input gz_pkg::symbol_t init_symbol,
    input logic init_take,
    input logic sweep_active,
    input gz_pkg::symbol_t sweep_symbol,
    input logic sweep_take,

    // Ops
    input logic op_valid,
    input gz_pkg::op_kind_e op_kind,
    input gz_pkg::symbol_t op_symbol,
    input gz_pkg::venue_t op_venue
);

  import gz_pkg::*;

  localparam int CREDITS = EGRESS_DEPTH + 1;
  localparam int SNAP_W = 32;
  localparam int SNAP_DEPTH = RESERVED_DEPTH;
  localparam int SNAP_INDEX_W = $clog2(SNAP_DEPTH);
  localparam int SNAP_COUNT_W = $clog2(SNAP_DEPTH + 1);

  // Track time order of the input
  logic started;
  logic time_strict;
  stamp_t last_time;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      time_strict <= 1'b1;
    end else begin
      started <= 1'b1;
      if (started && time_ns <= last_time) begin
        time_strict <= 1'b0;
      end
    end
    last_time <= time_ns;
  end

  a_time_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> time_ns >= last_time);

  // Leaf handshakes
  a_release_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n) (release_take & ~unreleased) == '0);

  a_pay_with_release :
  assert property (@(posedge clk) disable iff (!rst_n) (pay & ~release_take) == '0);

  a_pay_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) (pay & ~has_credit) == '0);

  // Grant rules
  logic live_slot;
  assign live_slot = slot && !sweep_take;

  a_grant_in_live_slot :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> live_slot && (credit_root_valid || spare_root_valid));

  a_credit_first :
  assert property (@(posedge clk) disable iff (!rst_n) grant && credit_root_valid |-> grant_venue == credit_root_venue);

  a_spare_when_no_credit :
  assert property (@(posedge clk) disable iff (!rst_n) grant && !credit_root_valid |-> grant_venue == spare_root_venue);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) live_slot && (credit_root_valid || spare_root_valid) |-> grant);

  a_head_follows_pop :
  assert property (@(posedge clk) disable iff (!rst_n) grant |=> head_valid && head_venue == $past(
      grant_venue
  ));

  a_no_head_without_pop :
  assert property (@(posedge clk) disable iff (!rst_n) started && !$past(
      grant
  ) |-> !head_valid);

  // Egress credit
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUTSTANDING_W'(CREDITS));

  a_issue_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> outstanding < OUTSTANDING_W'(CREDITS));

  a_return_bound :
  assert property (@(posedge clk) disable iff (!rst_n) OUTSTANDING_W'(returned) <= outstanding);

  a_issue_is_slot :
  assert property (@(posedge clk) disable iff (!rst_n) issue == (sweep_take || grant));

  // Init ops
  a_init_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> init_take && !slot && !issue);

  a_init_op :
  assert property (@(posedge clk) disable iff (!rst_n) started && init_active |-> ##2 op_valid && op_kind == OP_INIT && op_symbol == $past(
      init_symbol, 2
  ));

  // Sweep cadence, counted independently of the issue stage
  logic [2:0] slot_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_phase <= '0;
    end else if (slot) begin
      slot_phase <= slot_phase + 3'd1;
    end
  end

  a_slot_definition :
  assert property (@(posedge clk) disable iff (!rst_n) slot == (!init_active && outstanding < OUTSTANDING_W'(CREDITS)));

  a_sweep_cadence :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_take == (slot && sweep_active && slot_phase == 3'(SWEEP_PERIOD - 1)));

  a_sweep_op :
  assert property (@(posedge clk) disable iff (!rst_n) started && sweep_take |-> ##2 op_valid && op_kind == OP_SWEEP && op_symbol == $past(
      sweep_symbol, 2
  ));

  a_live_op :
  assert property (@(posedge clk) disable iff (!rst_n) started && grant |-> ##2 op_valid && op_venue == $past(
      grant_venue, 2
  ) && (op_kind == OP_UPDATE || op_kind == OP_CLEAR));

  a_no_idle_op :
  assert property (@(posedge clk) disable iff (!rst_n) started && (!init_active && !sweep_take && !grant) |-> ##2 !op_valid);

  // Conforming venues: never backlogged, never a spare token since reset
  logic [NUM_VENUES-1:0] conforming;
  logic [NUM_VENUES-1:0] conforming_next;
  int nonconforming_count;

  always_comb begin
    conforming_next = conforming;
    for (int v = 0; v < NUM_VENUES; v++) begin
      if (backlogged[v] || (release_take[v] && !pay[v])) begin
        conforming_next[v] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      conforming <= '1;
    end else begin
      conforming <= conforming_next;
    end
  end

  always_comb begin
    nonconforming_count = 0;
    for (int v = 0; v < NUM_VENUES; v++) begin
      nonconforming_count += int'(!conforming_next[v]);
    end
  end

  // Order among conforming venues, from the popped heads
  logic head_conforming;
  logic order_seen;
  stamp_t order_stamp;
  venue_t order_venue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_conforming <= 1'b0;
      order_seen <= 1'b0;
    end else begin
      head_conforming <= grant && conforming_next[grant_venue];
      if (head_valid && head_conforming) begin
        order_seen <= 1'b1;
      end
    end
    if (head_valid && head_conforming) begin
      order_stamp <= head_stamp;
      order_venue <= head_venue;
    end
  end

  a_conforming_order :
  assert property (@(posedge clk) disable iff (!rst_n) time_strict && head_valid && head_conforming && order_seen |->
      head_stamp > order_stamp || (head_stamp == order_stamp && head_venue > order_venue));

  // Isolation: other grants between a conforming release and its grant
  logic [SNAP_W-1:0] other_grants;
  logic [SNAP_W-1:0] snapshot[NUM_VENUES][SNAP_DEPTH];
  logic [SNAP_INDEX_W-1:0] snap_read[NUM_VENUES];
  logic [SNAP_INDEX_W-1:0] snap_write[NUM_VENUES];
  logic [SNAP_COUNT_W-1:0] snap_count[NUM_VENUES];
  logic grant_other;
  int isolation_bound;

  assign grant_other = grant && (!credit_root_valid || !conforming_next[grant_venue]);
  assign isolation_bound = (TREE_LEVELS + 2) + (2 * TREE_LEVELS + 1) * nonconforming_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      other_grants <= '0;
      for (int v = 0; v < NUM_VENUES; v++) begin
        snap_read[v] <= '0;
        snap_write[v] <= '0;
        snap_count[v] <= '0;
      end
    end else begin
      other_grants <= other_grants + SNAP_W'(grant_other);
      for (int v = 0; v < NUM_VENUES; v++) begin
        if (release_take[v]) begin
          snapshot[v][snap_write[v]] <= other_grants;
          snap_write[v] <= snap_write[v] + SNAP_INDEX_W'(1);
        end
        if (grant && grant_venue == venue_t'(v)) begin
          snap_read[v] <= snap_read[v] + SNAP_INDEX_W'(1);
        end
        snap_count[v] <= snap_count[v] + SNAP_COUNT_W'(release_take[v]) -
            SNAP_COUNT_W'(grant && grant_venue == venue_t'(v));
      end
    end
  end

  logic [SNAP_W-1:0] waited;
  assign waited = other_grants - snapshot[grant_venue][snap_read[grant_venue]];

  a_isolation :
  assert property (@(posedge clk) disable iff (!rst_n) time_strict && grant && credit_root_valid && conforming_next[grant_venue] |->
      int'(waited) <= isolation_bound);

  a_snapshot_depth :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> snap_count[grant_venue] != '0);

endmodule

bind gz_sequencer gz_sequencer_chk #(
    .NUM_VENUES(NUM_VENUES),
    .RESERVED_DEPTH(RESERVED_DEPTH),
    .EGRESS_DEPTH(EGRESS_DEPTH),
    .TREE_LEVELS(TREE_LEVELS),
    .OUTSTANDING_W($clog2(gz_pkg::EGRESS_DEPTH + 2) + 1)
) u_sequencer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .time_ns(time_ns),
    .unreleased(unreleased),
    .backlogged(backlogged),
    .release_take(release_take),
    .pay(pay),
    .has_credit(has_credit),
    .credit_root_valid(credit_root_valid),
    .credit_root_venue(credit_root_token.venue),
    .spare_root_valid(spare_root_valid),
    .spare_root_venue(spare_root_token.venue),
    .slot(slot),
    .grant(grant),
    .grant_venue(grant_venue),
    .head_valid(head_valid),
    .head_venue(head_venue),
    .head_stamp(head.stamp),
    .issue(issue),
    .outstanding(u_issue.outstanding),
    .returned(returned),
    .init_active(walk.init_active),
    .init_symbol(walk.init_symbol),
    .init_take(walk.init_take),
    .sweep_active(walk.sweep_active),
    .sweep_symbol(walk.sweep_symbol),
    .sweep_take(walk.sweep_take),
    .op_valid(op_valid),
    .op_kind(op.kind),
    .op_symbol(op.symbol),
    .op_venue(op.venue)
);
