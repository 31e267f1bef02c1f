// Fair sequencer

module gz_sequencer #(
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES,
    parameter int RESERVED_DEPTH = gz_pkg::RESERVED_DEPTH,
    parameter int EGRESS_DEPTH = gz_pkg::EGRESS_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic [gz_pkg::TIME_W-1:0] time_ns,
    gz_config_if.user config_bus,
    gz_queue_if.sequencer queue,
    gz_walk_if.issue walk,
    gz_credit_if.sequencer credit,
    gz_op_if.source op_out
);

  import gz_pkg::token_t;
  import gz_pkg::stamp_t;
  import gz_pkg::venue_t;
  import gz_pkg::entry_t;
  import gz_pkg::op_t;
  import gz_pkg::RELEASE_DELAY;

  localparam int TREE_LEVELS = $clog2(NUM_VENUES);

  stamp_t time_delay[RELEASE_DELAY];
  stamp_t release_time;
  stamp_t fresh_time;

  logic [NUM_VENUES-1:0] unreleased;
  logic [NUM_VENUES-1:0] backlogged;
  logic [NUM_VENUES-1:0] release_take;
  logic [NUM_VENUES-1:0] pay;
  logic [NUM_VENUES-1:0] has_credit;
  // The root keys are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  token_t credit_root_token;
  token_t spare_root_token;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NUM_VENUES-1:0] credit_leaf_valid;
  token_t [NUM_VENUES-1:0] credit_leaf_token;
  stamp_t [NUM_VENUES-1:0] credit_leaf_tail_key;
  stamp_t [NUM_VENUES-1:0] credit_leaf_push_key;
  logic [NUM_VENUES-1:0] credit_leaf_from_tail;
  logic [NUM_VENUES-1:0] credit_leaf_from_push;
  logic [NUM_VENUES-1:0] credit_leaf_wanted;
  logic [NUM_VENUES-1:0] credit_leaf_pop;
  logic [NUM_VENUES-1:0] spare_leaf_valid;
  token_t [NUM_VENUES-1:0] spare_leaf_token;
  stamp_t [NUM_VENUES-1:0] spare_leaf_tail_key;
  stamp_t [NUM_VENUES-1:0] spare_leaf_push_key;
  logic [NUM_VENUES-1:0] spare_leaf_from_tail;
  logic [NUM_VENUES-1:0] spare_leaf_from_push;
  logic [NUM_VENUES-1:0] spare_leaf_wanted;
  logic [NUM_VENUES-1:0] spare_leaf_pop;
  logic [NUM_VENUES-1:0] spare_granted;
  logic [NUM_VENUES-1:0] credit_granted;
  logic [NUM_VENUES-1:0] on_time_waiting;
  logic [NUM_VENUES-1:0] keyed_late;
  logic [NUM_VENUES-1:0] credit_floor_push;
  logic [NUM_VENUES-1:0] spare_floor_push;
  logic [NUM_VENUES-1:0] spare_floor_open;
  // Spare pushes are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  `pragma diagnostic push
  `pragma diagnostic ignore="-Wunused-but-set-variable"
  logic [NUM_VENUES-1:0] spare_leaf_push;
  `pragma diagnostic pop
  /* verilator lint_on UNUSEDSIGNAL */

  logic credit_root_valid;
  logic credit_root_pop;
  logic spare_root_valid;
  logic spare_root_ready;
  logic spare_root_pop;

  logic slot;
  logic grant;
  venue_t grant_venue;
  logic issue;
  logic [1:0] returned;

  logic head_valid;
  venue_t head_venue;
  entry_t head;
  logic op_valid;
  op_t op;

  // Delay the time input to the release stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < RELEASE_DELAY; i++) begin
        time_delay[i] <= '0;
      end
    end else begin
      time_delay[0] <= time_ns;
      for (int i = 1; i < RELEASE_DELAY; i++) begin
        time_delay[i] <= time_delay[i-1];
      end
    end
  end

  // Stamps of entries first releasable in this cycle and in the next
  assign release_time = time_delay[RELEASE_DELAY-1];
  assign fresh_time = time_delay[RELEASE_DELAY-2];

  // Venue leaves and credits
  assign unreleased = queue.unreleased;
  assign backlogged = queue.backlogged;
  assign queue.release_take = release_take;

  for (genvar v = 0; v < NUM_VENUES; v++) begin : g_venue
    gz_seq_credit #(
        .RESERVED_DEPTH(RESERVED_DEPTH)
    ) u_credit (
        .clk(clk),
        .rst_n(rst_n),
        .slot(slot),
        .pay(pay[v]),
        .share(config_bus.active.share[v]),
        .credit_max(config_bus.active.credit_max[v]),
        .release_count(queue.release_count[v]),
        .has_credit(has_credit[v])
    );

    gz_seq_leaf #(
        .VENUE(v),
        .TREE_LEVELS(TREE_LEVELS)
    ) u_leaf (
        .clk(clk),
        .rst_n(rst_n),
        .unreleased(unreleased[v]),
        .release_count(queue.release_count[v]),
        .release_stamp(queue.release_stamp[v]),
        .backlogged(backlogged[v]),
        .release_time(release_time),
        .has_credit(has_credit[v]),
        .release_take(release_take[v]),
        .pay(pay[v]),
        .credit_valid(credit_leaf_valid[v]),
        .credit_token(credit_leaf_token[v]),
        .credit_tail_key(credit_leaf_tail_key[v]),
        .credit_push_key(credit_leaf_push_key[v]),
        .credit_from_tail(credit_leaf_from_tail[v]),
        .credit_from_push(credit_leaf_from_push[v]),
        .credit_wanted(credit_leaf_wanted[v]),
        .credit_pop(credit_leaf_pop[v]),
        .spare_valid(spare_leaf_valid[v]),
        .spare_token(spare_leaf_token[v]),
        .spare_tail_key(spare_leaf_tail_key[v]),
        .spare_push_key(spare_leaf_push_key[v]),
        .spare_from_tail(spare_leaf_from_tail[v]),
        .spare_from_push(spare_leaf_from_push[v]),
        .spare_wanted(spare_leaf_wanted[v]),
        .spare_pop(spare_leaf_pop[v]),
        .spare_push(spare_leaf_push[v]),
        .credit_granted(credit_granted[v]),
        .spare_granted(spare_granted[v]),
        .on_time_waiting(on_time_waiting[v]),
        .keyed_late(keyed_late[v]),
        .credit_floor_push(credit_floor_push[v]),
        .spare_floor_push(spare_floor_push[v]),
        .spare_floor_open(spare_floor_open[v])
    );

    assign spare_granted[v]  = spare_root_pop && (spare_root_token.venue == venue_t'(v));
    assign credit_granted[v] = credit_root_pop && (credit_root_token.venue == venue_t'(v));
  end

  // Credit and spare trees
  // A credit leaf's bound is the key of the token it releases in the cycle or
  // the fresh time, and neither is open.
  gz_seq_tree #(
      .NUM_VENUES(NUM_VENUES)
  ) u_credit_tree (
      .clk(clk),
      .rst_n(rst_n),
      .release_time(release_time),
      .fresh_time(fresh_time),
      .leaf_valid(credit_leaf_valid),
      .leaf_token(credit_leaf_token),
      .leaf_tail_key(credit_leaf_tail_key),
      .leaf_push_key(credit_leaf_push_key),
      .leaf_from_tail(credit_leaf_from_tail),
      .leaf_from_push(credit_leaf_from_push),
      .leaf_wanted(credit_leaf_wanted),
      .leaf_stamp(queue.release_stamp),
      .leaf_keyed_late(keyed_late),
      .leaf_floor_push(credit_floor_push),
      .leaf_floor_open('0),
      .leaf_pop(credit_leaf_pop),
      .root_pop(credit_root_pop),
      .root_valid(credit_root_valid),
      .root_token(credit_root_token)
  );

  gz_seq_tree #(
      .NUM_VENUES(NUM_VENUES)
  ) u_spare_tree (
      .clk(clk),
      .rst_n(rst_n),
      .release_time(release_time),
      .fresh_time(fresh_time),
      .leaf_valid(spare_leaf_valid),
      .leaf_token(spare_leaf_token),
      .leaf_tail_key(spare_leaf_tail_key),
      .leaf_push_key(spare_leaf_push_key),
      .leaf_from_tail(spare_leaf_from_tail),
      .leaf_from_push(spare_leaf_from_push),
      .leaf_wanted(spare_leaf_wanted),
      .leaf_stamp(queue.release_stamp),
      .leaf_keyed_late(keyed_late),
      .leaf_floor_push(spare_floor_push),
      .leaf_floor_open(spare_floor_open),
      .leaf_pop(spare_leaf_pop),
      .root_pop(spare_root_pop),
      .root_valid(spare_root_valid),
      .root_token(spare_root_token)
  );

  // Hold the spare root while its venue has a credit token released on time
  // in the credit tree. A grant pops the venue's oldest entry, which would
  // then be the entry of that token, ahead of older conforming entries that
  // may still be climbing the credit tree.
  assign spare_root_ready = spare_root_valid && !on_time_waiting[spare_root_token.venue];

  // Grant and issue
  assign returned = credit.returned;
  assign head_valid = queue.head_valid;
  assign head_venue = queue.head_venue;
  assign head = queue.head;

  gz_issue #(
      .EGRESS_DEPTH(EGRESS_DEPTH)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .tie_rule(config_bus.active.tie_rule),
      .rank(config_bus.active.rank),
      .epoch(config_bus.epoch),
      .effective_mask(walk.effective_mask),
      .init_active(walk.init_active),
      .init_symbol(walk.init_symbol),
      .init_take(walk.init_take),
      .sweep_active(walk.sweep_active),
      .sweep_symbol(walk.sweep_symbol),
      .sweep_take(walk.sweep_take),
      .issue(issue),
      .returned(returned),
      .credit_root_valid(credit_root_valid),
      .credit_root_venue(credit_root_token.venue),
      .credit_root_pop(credit_root_pop),
      .spare_root_valid(spare_root_ready),
      .spare_root_venue(spare_root_token.venue),
      .spare_root_pop(spare_root_pop),
      .slot(slot),
      .grant(grant),
      .grant_venue(grant_venue),
      .head_valid(head_valid),
      .head_venue(head_venue),
      .head(head),
      .op_valid(op_valid),
      .op(op)
  );

  assign queue.pop_valid = grant;
  assign queue.pop_venue = grant_venue;
  assign credit.issue = issue;
  assign op_out.valid = op_valid;
  assign op_out.op = op;

endmodule
