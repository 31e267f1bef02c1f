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
    input gz_pkg::stamp_t release_time,
    input gz_pkg::stamp_t fresh_time,

    // Leaves
    input logic [NUM_VENUES-1:0] unreleased,
    input logic [NUM_VENUES-1:0] backlogged,
    input logic [NUM_VENUES-1:0] release_take,
    input logic [NUM_VENUES-1:0] pay,
    input logic [NUM_VENUES-1:0] has_credit,
    input gz_pkg::stamp_t [NUM_VENUES-1:0] release_stamp,
    input gz_pkg::stamp_t [NUM_VENUES-1:0] credit_push_key,
    input gz_pkg::stamp_t [NUM_VENUES-1:0] spare_push_key,
    input logic [NUM_VENUES-1:0] spare_push,

    // Trees, in heap numbering with leaf v at NUM_VENUES+v
    input logic [2*NUM_VENUES-1:1] credit_valid,
    input gz_pkg::token_t [2*NUM_VENUES-1:1] credit_tokens,
    input gz_pkg::stamp_t [2*NUM_VENUES-1:1] credit_tail_key,
    input logic [2*NUM_VENUES-1:1] credit_pop,
    input logic [2*NUM_VENUES-1:2] credit_below,
    input gz_pkg::stamp_t [NUM_VENUES-1:2] credit_floor_key,
    input logic [2*NUM_VENUES-1:1] spare_valid,
    input gz_pkg::token_t [2*NUM_VENUES-1:1] spare_tokens,
    input gz_pkg::stamp_t [2*NUM_VENUES-1:1] spare_tail_key,
    input logic [2*NUM_VENUES-1:1] spare_pop,

    // Roots and grant
    input logic credit_root_valid,
    input gz_pkg::venue_t credit_root_venue,
    input logic spare_head_valid,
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

  // Delay the time input as the release stage should
  stamp_t [RELEASE_DELAY-1:0] time_delay;
  stamp_t release_ref;
  stamp_t fresh_ref;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_delay <= '0;
    end else begin
      time_delay <= {time_delay[RELEASE_DELAY-2:0], time_ns};
    end
  end

  assign release_ref = time_delay[RELEASE_DELAY-1];
  assign fresh_ref = time_delay[RELEASE_DELAY-2];

  a_release_time :
  assert property (@(posedge clk) disable iff (!rst_n) release_time == release_ref && fresh_time == fresh_ref)
  else $error("the release stage does not see the time of three cycles before");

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

  a_root_granted :
  assert property (@(posedge clk) disable iff (!rst_n) live_slot && (credit_root_valid || spare_root_valid) |-> grant)
  else $error("a live slot passed a root token that could be granted");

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

  // Shadow of every token FIFO in both trees
  // Each FIFO is rebuilt from its pushes and pops, so the keys below come
  // from this model and the design's heads and tail keys are checked
  // against it.
  localparam int LAST = 2 * NUM_VENUES - 1;

  typedef struct packed {
    logic [1:0] count;
    token_t head;
    token_t tail;
  } fifo_t;

  fifo_t [LAST:1] credit_fifo;
  logic [LAST:2] credit_below_q;
  fifo_t [LAST:1] spare_fifo;
  logic [LAST:1] credit_push;
  logic [LAST:1] spare_fifo_push;
  token_t [LAST:1] credit_push_token;
  token_t [LAST:1] spare_push_token;

  function automatic fifo_t fifo_next(fifo_t fifo, logic push, token_t push_token, logic pop);
    fifo_t next;
    next = fifo;
    if (pop && fifo.count == 2'd2) begin
      next.head = fifo.tail;
    end else if (push && (fifo.count == 2'd0 || pop)) begin
      next.head = push_token;
    end
    if (push && fifo.count != 2'd0 && !pop) begin
      next.tail = push_token;
    end
    next.count = fifo.count + 2'(push) - 2'(pop);
    return next;
  endfunction

  function automatic token_t leaf_token(stamp_t key, int venue);
    token_t token;
    token.key = key;
    token.venue = venue_t'(venue);
    return token;
  endfunction

  function automatic logic in_subtree(int node, int top);
    logic found;
    found = 1'b0;
    for (int level = 0; level <= TREE_LEVELS; level++) begin
      found |= (node >> level) == top;
    end
    return found;
  endfunction

  function automatic logic token_le(token_t first, token_t second);
    return (first.key < second.key) || ((first.key == second.key) && (first.venue <= second.venue));
  endfunction

  function automatic logic token_lt(token_t first, token_t second);
    return (first.key < second.key) || ((first.key == second.key) && (first.venue < second.venue));
  endfunction

  always_comb begin
    for (int n = 1; n <= LAST; n++) begin
      if (n < NUM_VENUES) begin
        credit_push[n] = credit_pop[2*n] || credit_pop[2*n+1];
        credit_push_token[n] = credit_pop[2*n+1] ? credit_tokens[2*n+1] : credit_tokens[2*n];
        spare_fifo_push[n] = spare_pop[2*n] || spare_pop[2*n+1];
        spare_push_token[n] = spare_pop[2*n+1] ? spare_tokens[2*n+1] : spare_tokens[2*n];
      end else begin
        credit_push[n] = pay[n-NUM_VENUES];
        credit_push_token[n] = leaf_token(credit_push_key[n-NUM_VENUES], n - NUM_VENUES);
        spare_fifo_push[n] = spare_push[n-NUM_VENUES];
        spare_push_token[n] = leaf_token(spare_push_key[n-NUM_VENUES], n - NUM_VENUES);
      end
    end
  end

  // Register what was climbing below each child, as the nodes sample it a
  // cycle before a lone head moves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_below_q <= '0;
    end else begin
      credit_below_q <= credit_below;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 1; n <= LAST; n++) begin
        credit_fifo[n].count <= '0;
        spare_fifo[n].count <= '0;
      end
    end else begin
      for (int n = 1; n <= LAST; n++) begin
        credit_fifo[n] <= fifo_next(credit_fifo[n], credit_push[n], credit_push_token[n], credit_pop[n]);
        spare_fifo[n] <= fifo_next(
            spare_fifo[n], spare_fifo_push[n], spare_push_token[n], spare_pop[n]
        );
      end
    end
  end

  // Compare the design's FIFOs with the shadow
  logic shadow_match;

  always_comb begin
    shadow_match = 1'b1;
    for (int n = 1; n <= LAST; n++) begin
      shadow_match &= credit_valid[n] == (credit_fifo[n].count != '0);
      shadow_match &= spare_valid[n] == (spare_fifo[n].count != '0);
      shadow_match &= credit_fifo[n].count == '0 || credit_tokens[n] == credit_fifo[n].head;
      shadow_match &= spare_fifo[n].count == '0 || spare_tokens[n] == spare_fifo[n].head;
      shadow_match &= credit_fifo[n].count != 2'd2 || credit_tail_key[n] == credit_fifo[n].tail.key;
      shadow_match &= spare_fifo[n].count != 2'd2 || spare_tail_key[n] == spare_fifo[n].tail.key;
      shadow_match &= credit_fifo[n].count <= 2'd2 && spare_fifo[n].count <= 2'd2;
    end
  end

  a_fifo_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> shadow_match)
  else $error("a sequencer FIFO differs from its shadow");

  // Keying rule
  // A backlogged venue takes the later of the stamp and the delayed time,
  // every other venue its stamp. The ingress flags a venue with entries on its
  // overflow path or a refilled candidate. The venue is also backlogged while it
  // holds spare tokens, and in the cycle after a backlogged cycle in which it
  // had an entry to release.
  logic [NUM_VENUES-1:0][7:0] spare_held;
  logic [NUM_VENUES-1:0] late;
  logic [NUM_VENUES-1:0] late_after;
  logic key_rule;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_held <= '0;
      late_after <= '0;
    end else begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        spare_held[v] <= spare_held[v] + 8'(release_take[v] && !pay[v]) -
            8'(grant && !credit_root_valid && spare_root_venue == venue_t'(v));
        late_after[v] <= late[v] && unreleased[v];
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      late[v] = backlogged[v] || spare_held[v] != '0 || late_after[v];
    end
  end

  always_comb begin
    stamp_t later;
    stamp_t expected;
    key_rule = 1'b1;
    for (int v = 0; v < NUM_VENUES; v++) begin
      later = (release_stamp[v] < release_ref) ? release_ref : release_stamp[v];
      expected = late[v] ? later : release_stamp[v];
      if (pay[v]) begin
        key_rule &= credit_push_key[v] == expected;
      end
      if (release_take[v] && !pay[v]) begin
        key_rule &= spare_push_key[v] == expected;
      end
    end
  end

  a_key_rule :
  assert property (@(posedge clk) disable iff (!rst_n) key_rule)
  else $error("a token was keyed against the keying rule");

  // Tokens per venue: one for every released entry not yet popped
  logic [NUM_VENUES-1:0][7:0] released_count;
  logic token_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_count <= '0;
    end else begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        released_count[v] <= released_count[v] + 8'(release_take[v]) -
            8'(grant && grant_venue == venue_t'(v));
      end
    end
  end

  always_comb begin
    int credit_tokens_held;
    int spare_tokens_held;
    token_count = 1'b1;
    for (int v = 0; v < NUM_VENUES; v++) begin
      credit_tokens_held = 0;
      spare_tokens_held = 0;
      for (int n = 1; n <= LAST; n++) begin
        credit_tokens_held += int'(credit_fifo[n].count != '0 && credit_fifo[n].head.venue == venue_t'(v));
        credit_tokens_held += int'(credit_fifo[n].count == 2'd2 && credit_fifo[n].tail.venue == venue_t'(v));
        spare_tokens_held += int'(spare_fifo[n].count != '0 && spare_fifo[n].head.venue == venue_t'(v));
        spare_tokens_held += int'(spare_fifo[n].count == 2'd2 && spare_fifo[n].tail.venue == venue_t'(v));
      end
      token_count &= credit_tokens_held + spare_tokens_held == int'(released_count[v]);
      token_count &= spare_tokens_held == int'(spare_held[v]);
    end
  end

  a_token_count :
  assert property (@(posedge clk) disable iff (!rst_n) token_count)
  else $error("the tokens of a venue differ from its released entries");

  // Mark each credit token late or on time as its leaf keyed it
  logic [LAST:1] late_head;
  logic [LAST:1] late_tail;
  logic [LAST:1] late_push;
  logic [NUM_VENUES-1:0] late_waiting;
  logic [NUM_VENUES-1:0] on_time_waiting;

  always_comb begin
    for (int n = 1; n < NUM_VENUES; n++) begin
      late_push[n] = credit_pop[2*n+1] ? late_head[2*n+1] : late_head[2*n];
    end
    for (int v = 0; v < NUM_VENUES; v++) begin
      late_push[NUM_VENUES+v] = late[v];
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 1; n <= LAST; n++) begin
      if (credit_pop[n] && credit_fifo[n].count == 2'd2) begin
        late_head[n] <= late_tail[n];
      end else if (credit_push[n] && (credit_fifo[n].count == 2'd0 || credit_pop[n])) begin
        late_head[n] <= late_push[n];
      end
      if (credit_push[n] && credit_fifo[n].count != 2'd0 && !credit_pop[n]) begin
        late_tail[n] <= late_push[n];
      end
    end
  end

  // Find the venues with late or on-time credit tokens in the credit tree
  always_comb begin
    late_waiting = '0;
    on_time_waiting = '0;
    for (int n = 1; n <= LAST; n++) begin
      if (credit_fifo[n].count != '0) begin
        if (late_head[n]) begin
          late_waiting[credit_fifo[n].head.venue] = 1'b1;
        end else begin
          on_time_waiting[credit_fifo[n].head.venue] = 1'b1;
        end
      end
      if (credit_fifo[n].count == 2'd2) begin
        if (late_tail[n]) begin
          late_waiting[credit_fifo[n].tail.venue] = 1'b1;
        end else begin
          on_time_waiting[credit_fifo[n].tail.venue] = 1'b1;
        end
      end
    end
  end

  // Spare root hold
  a_spare_root_hold :
  assert property (@(posedge clk) disable iff (!rst_n) grant && !credit_root_valid |->
      !on_time_waiting[grant_venue])
  else $error("a spare grant went to a venue with an on-time credit token in the credit tree");

  a_spare_root_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      spare_root_valid == (spare_head_valid && !on_time_waiting[spare_root_venue]))
  else $error("the spare root is refused other than for an on-time credit token of its venue");

  // Merge invariants of the credit tree, for tokens of conforming venues
  // They hold while time advances in every cycle.
  logic keys_past;
  logic fifo_order;
  logic above_below;
  logic floor_past;
  logic floor_order;
  logic quiet_empty;
  logic after_grant;
  logic grant_seen;
  token_t grant_last;

  always_comb begin
    keys_past = 1'b1;
    for (int n = 1; n <= LAST; n++) begin
      keys_past &= credit_fifo[n].count == '0 || credit_fifo[n].head.key < release_ref;
      keys_past &= credit_fifo[n].count != 2'd2 || credit_fifo[n].tail.key < release_ref;
      keys_past &= spare_fifo[n].count == '0 || spare_fifo[n].head.key < release_ref;
      keys_past &= spare_fifo[n].count != 2'd2 || spare_fifo[n].tail.key < release_ref;
    end
  end

  always_comb begin
    fifo_order = 1'b1;
    above_below = 1'b1;
    for (int n = 1; n <= LAST; n++) begin
      if (credit_fifo[n].count == 2'd2 && conforming[credit_fifo[n].tail.venue]) begin
        fifo_order &= token_le(credit_fifo[n].head, credit_fifo[n].tail);
      end

      // A token that left a subtree is no later than a conforming token or
      // candidate still below it
      for (int s = 0; s < 2; s++) begin
        if (credit_fifo[n].count > 2'(s)) begin
          for (int m = n + 1; m <= LAST; m++) begin
            if (in_subtree(m, n)) begin
              if (credit_fifo[m].count != '0 && conforming[credit_fifo[m].head.venue]) begin
                above_below &= token_le(s == 0 ? credit_fifo[n].head : credit_fifo[n].tail, credit_fifo[m].head);
              end
              if (credit_fifo[m].count == 2'd2 && conforming[credit_fifo[m].tail.venue]) begin
                above_below &= token_le(s == 0 ? credit_fifo[n].head : credit_fifo[n].tail, credit_fifo[m].tail);
              end
            end
          end
          for (int v = 0; v < NUM_VENUES; v++) begin
            if (in_subtree(NUM_VENUES + v, n) && unreleased[v] && conforming[v]) begin
              above_below &= token_lt(s == 0 ? credit_fifo[n].head : credit_fifo[n].tail,
                                      leaf_token(release_stamp[v], v));
            end
          end
        end
      end
    end
  end

  always_comb begin
    floor_past = 1'b1;
    floor_order = 1'b1;
    quiet_empty = 1'b1;
    for (int c = 2; c <= LAST; c++) begin
      if (c < NUM_VENUES) begin
        floor_past &= credit_floor_key[c] <= fresh_ref;
      end
      for (int m = c; m <= LAST; m++) begin
        if (in_subtree(m, c)) begin
          if (c < NUM_VENUES && m != c && credit_fifo[m].count != '0 &&
              conforming[credit_fifo[m].head.venue]) begin
            floor_order &= credit_fifo[m].head.key >= credit_floor_key[c];
          end
          if (c < NUM_VENUES && m != c && credit_fifo[m].count == 2'd2 &&
              conforming[credit_fifo[m].tail.venue]) begin
            floor_order &= credit_fifo[m].tail.key >= credit_floor_key[c];
          end
          if (m != c && !credit_below_q[c]) begin
            quiet_empty &= credit_fifo[m].count == '0;
          end
        end
      end
      for (int v = 0; v < NUM_VENUES; v++) begin
        if (in_subtree(NUM_VENUES + v, c) && unreleased[v] && conforming[v]) begin
          if (c < NUM_VENUES) begin
            floor_order &= release_stamp[v] >= credit_floor_key[c];
          end
          if (!credit_below_q[c] && (c < NUM_VENUES || credit_fifo[c].count == '0)) begin
            quiet_empty &= release_stamp[v] >= release_ref;
          end
        end
      end
    end
  end

  // Conforming tokens and candidates come after the last conforming grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_seen <= 1'b0;
    end else if (grant && credit_root_valid && conforming_next[grant_venue]) begin
      grant_seen <= 1'b1;
    end
    if (grant && credit_root_valid && conforming_next[grant_venue]) begin
      grant_last <= credit_tokens[1];
    end
  end

  always_comb begin
    after_grant = 1'b1;
    if (grant_seen) begin
      for (int n = 1; n <= LAST; n++) begin
        if (credit_fifo[n].count != '0 && conforming[credit_fifo[n].head.venue]) begin
          after_grant &= token_lt(grant_last, credit_fifo[n].head);
        end
        if (credit_fifo[n].count == 2'd2 && conforming[credit_fifo[n].tail.venue]) begin
          after_grant &= token_lt(grant_last, credit_fifo[n].tail);
        end
      end
      for (int v = 0; v < NUM_VENUES; v++) begin
        if (unreleased[v] && conforming[v]) begin
          after_grant &= token_lt(grant_last, leaf_token(release_stamp[v], v));
        end
      end
    end
  end

  a_keys_past :
  assert property (@(posedge clk) disable iff (!rst_n) time_strict |-> keys_past)
  else $error("a token in a tree is keyed at or after the delayed time");

  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) time_strict |-> fifo_order)
  else $error("a credit FIFO holds a later token ahead of a conforming one");

  a_above_below :
  assert property (@(posedge clk) disable iff (!rst_n) time_strict |-> above_below)
  else $error("a token left a subtree ahead of an older conforming token");

  a_floor_past :
  assert property (@(posedge clk) disable iff (!rst_n) floor_past)
  else $error("a floor lies ahead of the fresh time");

  a_floor_order :
  assert property (@(posedge clk) disable iff (!rst_n) time_strict |-> floor_order)
  else $error("a conforming token below a tree position is keyed before its floor");

  a_quiet_empty :
  assert property (@(posedge clk) disable iff (!rst_n) time_strict |-> quiet_empty)
  else $error("a subtree without a pending flag holds tokens or an old candidate");

  a_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) time_strict |-> after_grant)
  else $error("a conforming token is older than the last conforming grant");

  // Conforming runs as the sequencer sees them: a venue conforms in a cycle
  // when it is not backlogged, has no late credit token in the credit tree and
  // releases no spare token. An entry belongs to the run when it was accepted
  // after the run began.
  logic [NUM_VENUES-1:0] conform_now;
  logic [NUM_VENUES-1:0] in_run;
  stamp_t [NUM_VENUES-1:0] run_start;
  logic [NUM_VENUES-1:0] run_candidate;

  always_comb begin
    for (int v = 0; v < NUM_VENUES; v++) begin
      conform_now[v] = !late[v] && !late_waiting[v] && !(release_take[v] && !pay[v]);
      run_candidate[v] = unreleased[v] && in_run[v] && release_stamp[v] >= run_start[v];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_run <= '1;
      run_start <= '0;
    end else begin
      for (int v = 0; v < NUM_VENUES; v++) begin
        if (!conform_now[v]) begin
          in_run[v] <= 1'b0;
        end else if (!in_run[v]) begin
          in_run[v] <= 1'b1;
          run_start[v] <= time_ns;
        end
      end
    end
  end

  // Tag the credit tokens of run entries released while their venue conforms
  logic [LAST:1] tag_head;
  logic [LAST:1] tag_tail;
  logic [LAST:1] tag_push;

  always_comb begin
    for (int n = 1; n < NUM_VENUES; n++) begin
      tag_push[n] = credit_pop[2*n+1] ? tag_head[2*n+1] : tag_head[2*n];
    end
    for (int v = 0; v < NUM_VENUES; v++) begin
      tag_push[NUM_VENUES+v] = run_candidate[v] && conform_now[v];
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 1; n <= LAST; n++) begin
      if (credit_pop[n] && credit_fifo[n].count == 2'd2) begin
        tag_head[n] <= tag_tail[n];
      end else if (credit_push[n] && (credit_fifo[n].count == 2'd0 || credit_pop[n])) begin
        tag_head[n] <= tag_push[n];
      end
      if (credit_push[n] && credit_fifo[n].count != 2'd0 && !credit_pop[n]) begin
        tag_tail[n] <= tag_push[n];
      end
    end
  end

  // Every tagged token is watched at once: the tokens ahead of it on its path
  // are no later, and so are the floors above it
  logic tagged_ahead;
  logic tagged_floor;
  logic run_path;
  logic grant_first;
  logic in_own_subtree;

  always_comb begin
    token_t watched;
    tagged_ahead = 1'b1;
    tagged_floor = 1'b1;
    for (int n = 1; n <= LAST; n++) begin
      for (int s = 0; s < 2; s++) begin
        if (credit_fifo[n].count > 2'(s) && (s == 0 ? tag_head[n] : tag_tail[n])) begin
          watched = (s == 0) ? credit_fifo[n].head : credit_fifo[n].tail;
          if (s == 1) begin
            tagged_ahead &= token_le(credit_fifo[n].head, watched);
          end
          for (int a = 1; a <= LAST; a++) begin
            if (a != n && in_subtree(n, a)) begin
              tagged_ahead &= credit_fifo[a].count == '0 || token_le(credit_fifo[a].head, watched);
              tagged_ahead &= credit_fifo[a].count != 2'd2 || token_le(credit_fifo[a].tail, watched);
              if (a >= 2 && a < NUM_VENUES) begin
                tagged_floor &= credit_floor_key[a] <= watched.key;
              end
            end
          end
        end
      end
    end
  end

  // A run candidate is no earlier than every token and floor on its path,
  // and later than every token its venue released within the run
  always_comb begin
    token_t candidate;
    run_path = 1'b1;
    for (int v = 0; v < NUM_VENUES; v++) begin
      candidate = leaf_token(release_stamp[v], v);
      if (run_candidate[v]) begin
        for (int n = 1; n <= LAST; n++) begin
          if (credit_fifo[n].count != '0 && credit_fifo[n].head.venue == venue_t'(v) &&
              credit_fifo[n].head.key >= run_start[v]) begin
            run_path &= credit_fifo[n].head.key < candidate.key;
          end
          if (credit_fifo[n].count == 2'd2 && credit_fifo[n].tail.venue == venue_t'(v) &&
              credit_fifo[n].tail.key >= run_start[v]) begin
            run_path &= credit_fifo[n].tail.key < candidate.key;
          end
          if (in_subtree(NUM_VENUES + v, n)) begin
            run_path &= credit_fifo[n].count == '0 || token_le(credit_fifo[n].head, candidate);
            run_path &= credit_fifo[n].count != 2'd2 || token_le(credit_fifo[n].tail, candidate);
            if (n >= 2 && n < NUM_VENUES) begin
              run_path &= credit_floor_key[n] <= candidate.key;
            end
          end
        end
      end
    end
  end

  // A credit grant is no later than any tagged token left in the tree
  always_comb begin
    grant_first = 1'b1;
    for (int n = 1; n <= LAST; n++) begin
      if (n > 1 && credit_fifo[n].count != '0 && tag_head[n]) begin
        grant_first &= token_le(credit_fifo[1].head, credit_fifo[n].head);
      end
      if (credit_fifo[n].count == 2'd2 && tag_tail[n]) begin
        grant_first &= token_le(credit_fifo[1].head, credit_fifo[n].tail);
      end
    end
  end

  // Tokens in a node FIFO come from its own subtree
  always_comb begin
    in_own_subtree = 1'b1;
    for (int n = 1; n < NUM_VENUES; n++) begin
      in_own_subtree &= !credit_valid[n] || in_subtree(NUM_VENUES + int'(credit_tokens[n].venue), n);
      in_own_subtree &= !spare_valid[n] || in_subtree(NUM_VENUES + int'(spare_tokens[n].venue), n);
    end
  end

  a_tagged_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) time_strict |-> tagged_ahead)
  else $error("a token ahead of a run token is later than it");

  a_tagged_floor :
  assert property (@(posedge clk) disable iff (!rst_n) time_strict |-> tagged_floor)
  else $error("a floor above a run token is later than its key");

  a_run_path :
  assert property (@(posedge clk) disable iff (!rst_n) time_strict |-> run_path)
  else $error("a run candidate is older than a token or floor on its path");

  a_grant_first :
  assert property (@(posedge clk) disable iff (!rst_n) time_strict && grant && credit_root_valid |-> grant_first)
  else $error("a credit grant passed an older run token");

  a_own_subtree :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> in_own_subtree)
  else $error("a node FIFO holds a token from outside its subtree");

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
  assign isolation_bound = (TREE_LEVELS + 2) + (2 * TREE_LEVELS + 2) * nonconforming_count;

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
    .release_time(release_time),
    .fresh_time(fresh_time),
    .unreleased(unreleased),
    .backlogged(backlogged),
    .release_take(release_take),
    .pay(pay),
    .has_credit(has_credit),
    .release_stamp(queue.release_stamp),
    .credit_push_key(credit_leaf_push_key),
    .spare_push_key(spare_leaf_push_key),
    .spare_push(spare_leaf_push),
    .credit_valid(u_credit_tree.valid),
    .credit_tokens(u_credit_tree.tokens),
    .credit_tail_key(u_credit_tree.tail_key),
    .credit_pop(u_credit_tree.pop),
    .credit_below(u_credit_tree.below),
    .credit_floor_key(u_credit_tree.floor_key),
    .spare_valid(u_spare_tree.valid),
    .spare_tokens(u_spare_tree.tokens),
    .spare_tail_key(u_spare_tree.tail_key),
    .spare_pop(u_spare_tree.pop),
    .credit_root_valid(credit_root_valid),
    .credit_root_venue(credit_root_token.venue),
    .spare_head_valid(spare_root_valid),
    .spare_root_valid(spare_root_ready),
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
