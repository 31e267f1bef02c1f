// Top-level cover points

module gz_cover_chk #(
    parameter gz_pkg::build_e BUILD = gz_pkg::BUILD_NBBO,
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES,
    parameter int EGRESS_DEPTH = gz_pkg::EGRESS_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_VENUES-1:0] venue_tvalid,
    input logic egress_tvalid,
    input logic egress_tready,
    input logic s_axil_awvalid,
    input logic s_axil_wvalid,
    input logic s_axil_arvalid
);

  import gz_pkg::*;

  // Internal signals are taken by name from the instances below gz_nbbo_top,
  // so a renamed RTL signal shows up as an elaboration error here.

  // Cycle count and reset history
  // The count starts from its declared value, which random start state does
  // not touch, so nothing is taken from the first cycles of a run.
  int unsigned cycles = 0;
  logic reset_before;
  logic traffic_before;
  logic traffic;
  logic armed;

  assign traffic = (venue_tvalid != '0) || egress_tvalid || issue_bus.valid || result_bus.valid;
  assign armed = cycles > 2;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    reset_before <= !rst_n;
    traffic_before <= traffic;
  end

  // Resets and first cycles
  logic first_cycle;

  assign first_cycle = armed && rst_n && reset_before;

  cp_reset_mid_traffic :
  cover property (@(posedge clk) armed && !rst_n && !reset_before && traffic_before);

  cp_first_cycle_venue :
  cover property (@(posedge clk) first_cycle && (venue_tvalid != '0));

  cp_first_cycle_egress :
  cover property (@(posedge clk) first_cycle && egress_tready);

  cp_first_cycle_axil_write :
  cover property (@(posedge clk) first_cycle && (s_axil_awvalid || s_axil_wvalid));

  cp_first_cycle_axil_read :
  cover property (@(posedge clk) first_cycle && s_axil_arvalid);

  // Published results
  logic published;
  beat_flags_t flags;
  venue_mask_t bid_winners;
  venue_mask_t ask_winners;
  venue_mask_t last_bid_holders;
  venue_mask_t last_ask_holders;

  assign published = u_publisher.check_publish;
  assign flags = u_publisher.check_flags;

  if (BUILD == BUILD_NBBO) begin : g_nbbo_result
    nbbo_result_t written;
    nbbo_result_t last;

    assign written = nbbo_result_t'(u_publisher.window_value[0]);
    assign last = nbbo_result_t'(u_publisher.last_value);
    assign bid_winners = written.bid.valid ? venue_mask_t'(1) << written.bid.venue : '0;
    assign ask_winners = written.ask.valid ? venue_mask_t'(1) << written.ask.venue : '0;
    assign last_bid_holders = last.bid.valid ? venue_mask_t'(1) << last.bid.venue : '0;
    assign last_ask_holders = last.ask.valid ? venue_mask_t'(1) << last.ask.venue : '0;
  end else begin : g_montage_result
    montage_result_t written;
    montage_result_t last;

    // Every venue of the top level counts as holding that side
    assign written = montage_result_t'(u_publisher.window_value[0]);
    assign last = montage_result_t'(u_publisher.last_value);
    assign bid_winners = written.bid[0].venues;
    assign ask_winners = written.ask[0].venues;
    assign last_bid_holders = last.bid[0].venues;
    assign last_ask_holders = last.ask[0].venues;
  end

  covergroup cg_winner with function sample(int venue, bit ask);
    cp_bid_winner : coverpoint venue iff (!ask) {bins venue[] = {[0 : NUM_VENUES - 1]};}
    cp_ask_winner : coverpoint venue iff (ask) {bins venue[] = {[0 : NUM_VENUES - 1]};}
  endgroup

  cg_winner winner = new();

  always @(posedge clk) begin
    if (rst_n && published) begin
      for (int venue = 0; venue < NUM_VENUES; venue++) begin
        if (bid_winners[venue]) winner.sample(venue, 1'b0);
        if (ask_winners[venue]) winner.sample(venue, 1'b1);
      end
    end
  end

  cp_locked :
  cover property (@(posedge clk) disable iff (!rst_n) published && flags.locked);

  cp_crossed :
  cover property (@(posedge clk) disable iff (!rst_n) published && flags.crossed);

  cp_side_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      published && (flags.bid_valid != flags.ask_valid));

  // Take the clearing venue from the op and the holders from the last value
  logic clear_checked;
  venue_t clear_venue;

  assign clear_checked = u_publisher.result_valid && (u_publisher.op_kind == OP_CLEAR);
  assign clear_venue = u_publisher.op_venue;

  cp_winner_clears :
  cover property (@(posedge clk) disable iff (!rst_n)
      clear_checked && (last_bid_holders[clear_venue] || last_ask_holders[clear_venue]));

  // Ties at the root of the nbbo trees
  // A tie is decided by size when the sizes differ under the size rule, by
  // time when the time decides and by rank when the times are equal too.
  if (BUILD == BUILD_NBBO) begin : g_nbbo_ties
    localparam int ROOT_LEVEL = $clog2(NUM_VENUES) - 1;

    logic root_valid;
    logic [1:0] tie;
    logic [1:0] by_size;
    logic [1:0] by_time;
    logic [1:0] by_rank;
    logic [1:0] full_tie;

    assign root_valid = g_nbbo.u_consolidate.stage_valid[ROOT_LEVEL];

    for (genvar side = 0; side < 2; side++) begin : g_side
      logic a_eligible;
      logic b_eligible;
      logic price_equal;
      logic size_equal;
      logic time_equal;
      tie_rule_e rule;

      if (side == 0) begin : g_bid
        assign a_eligible = g_nbbo.u_consolidate.g_node[1].u_bid.a_eligible;
        assign b_eligible = g_nbbo.u_consolidate.g_node[1].u_bid.b_eligible;
        assign price_equal = g_nbbo.u_consolidate.g_node[1].u_bid.price_equal;
        assign size_equal = g_nbbo.u_consolidate.g_node[1].u_bid.size_equal;
        assign time_equal = g_nbbo.u_consolidate.g_node[1].u_bid.time_equal;
        assign rule = g_nbbo.u_consolidate.g_node[1].u_bid.tie_rule;
      end else begin : g_ask
        assign a_eligible = g_nbbo.u_consolidate.g_node[1].u_ask.a_eligible;
        assign b_eligible = g_nbbo.u_consolidate.g_node[1].u_ask.b_eligible;
        assign price_equal = g_nbbo.u_consolidate.g_node[1].u_ask.price_equal;
        assign size_equal = g_nbbo.u_consolidate.g_node[1].u_ask.size_equal;
        assign time_equal = g_nbbo.u_consolidate.g_node[1].u_ask.time_equal;
        assign rule = g_nbbo.u_consolidate.g_node[1].u_ask.tie_rule;
      end

      assign tie[side] = root_valid && a_eligible && b_eligible && price_equal;
      assign by_size[side] = tie[side] && (rule == TIE_SIZE_TIME_RANK) && !size_equal;
      assign by_time[side] = tie[side] && ((rule == TIE_TIME_RANK) || size_equal) && !time_equal;
      assign by_rank[side] = tie[side] && ((rule == TIE_TIME_RANK) || size_equal) && time_equal;
      assign full_tie[side] = tie[side] && size_equal && time_equal;
    end

    cp_tie_size : cover property (@(posedge clk) disable iff (!rst_n) by_size != '0);

    cp_tie_time : cover property (@(posedge clk) disable iff (!rst_n) by_time != '0);

    cp_tie_rank : cover property (@(posedge clk) disable iff (!rst_n) by_rank != '0);

    cp_full_tie_rank : cover property (@(posedge clk) disable iff (!rst_n) full_tie != '0);
  end

  // Ops entering the quote table and its lock window
  logic op_valid;
  op_t op;
  logic op_live;

  assign op_valid = issue_bus.valid;
  assign op = issue_bus.op;
  assign op_live = (op.kind == OP_UPDATE) || (op.kind == OP_CLEAR);

  // Track a run of live ops on one symbol in consecutive cycles
  logic run_open;
  symbol_t run_symbol;
  venue_mask_t run_venues;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_open <= 1'b0;
      run_venues <= '0;
    end else if (op_valid && op_live) begin
      run_open <= 1'b1;
      run_symbol <= op.symbol;
      if (run_open && (op.symbol == run_symbol)) begin
        run_venues <= run_venues | (venue_mask_t'(1) << op.venue);
      end else begin
        run_venues <= venue_mask_t'(1) << op.venue;
      end
    end else begin
      run_open <= 1'b0;
      run_venues <= '0;
    end
  end

  cp_all_venues_one_symbol :
  cover property (@(posedge clk) disable iff (!rst_n) run_venues == '1);

  // Forward from the near (0) and far (1) lock entries
  logic merging;
  venue_mask_t own_columns;
  venue_mask_t near_columns;
  venue_mask_t far_columns;

  assign merging = u_quote_table.read2_valid;
  assign own_columns = u_quote_table.read2_written;
  assign near_columns = u_quote_table.near_hit & ~own_columns;
  assign far_columns = u_quote_table.far_hit & ~u_quote_table.near_hit & ~own_columns;

  covergroup cg_forward with function sample(int entry);
    cp_forward : coverpoint entry {bins entry[] = {[0 : 1]};}
  endgroup

  cg_forward forward = new();

  always @(posedge clk) begin
    if (rst_n && merging) begin
      if (near_columns != '0) forward.sample(0);
      if (far_columns != '0) forward.sample(1);
    end
  end

  // Look for op kinds meeting on one symbol in the three table stages
  logic [2:0] stage_valid;
  op_kind_e [2:0] stage_kind;
  symbol_t [2:0] stage_symbol;
  logic window_one_symbol;
  logic window_init;
  logic window_sweep;
  logic window_live;

  assign stage_valid = {u_quote_table.read2_valid, u_quote_table.read1_valid, op_valid};
  assign stage_kind = {u_quote_table.read2_op.kind, u_quote_table.read1_op.kind, op.kind};
  assign stage_symbol = {u_quote_table.read2_op.symbol, u_quote_table.read1_op.symbol, op.symbol};
  assign window_one_symbol = (stage_valid == '1) && (stage_symbol[0] == stage_symbol[1])
      && (stage_symbol[1] == stage_symbol[2]);

  always_comb begin
    window_init  = 1'b0;
    window_sweep = 1'b0;
    window_live  = 1'b0;
    for (int stage = 0; stage < 3; stage++) begin
      window_init |= stage_kind[stage] == OP_INIT;
      window_sweep |= stage_kind[stage] == OP_SWEEP;
      window_live |= (stage_kind[stage] == OP_UPDATE) || (stage_kind[stage] == OP_CLEAR);
    end
  end

  cp_init_sweep_live_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      window_one_symbol && window_init && window_sweep && window_live);

  // Sweep and live op on one symbol in any two of the table stages
  logic sweep_meets_live;

  always_comb begin
    sweep_meets_live = 1'b0;
    for (int first = 0; first < 3; first++) begin
      for (int second = 0; second < 3; second++) begin
        sweep_meets_live |= stage_valid[first] && stage_valid[second]
            && (stage_kind[first] == OP_SWEEP) && (stage_kind[second] inside {OP_UPDATE, OP_CLEAR})
            && (stage_symbol[first] == stage_symbol[second]);
      end
    end
  end

  // Commits, halts and staleness against the sweep
  logic sweep_active;
  logic commit;
  logic commit_swept;
  venue_mask_t halt_before;
  venue_mask_t stale_before;

  assign sweep_active = u_venue_state.sweep_active;
  assign commit = u_csr.commit_pulse;

  // Mark a sweep that a commit started
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_swept <= 1'b0;
    end else if (commit) begin
      commit_swept <= 1'b1;
    end else if (!sweep_active) begin
      commit_swept <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    halt_before  <= u_csr.halt;
    stale_before <= u_venue_state.stale;
  end

  cp_commit_sweep_live_symbol :
  cover property (@(posedge clk) disable iff (!rst_n)
      sweep_active && commit_swept && sweep_meets_live);

  cp_second_commit_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) commit && sweep_active && commit_swept);

  cp_refused_commit :
  cover property (@(posedge clk) disable iff (!rst_n) u_csr.commit_request && u_csr.commit_refused);

  cp_halt_during_sweep :
  cover property (@(posedge clk) disable iff (!rst_n)
      sweep_active && ((u_csr.halt & ~halt_before) != '0));

  cp_stale_during_sweep :
  cover property (@(posedge clk) disable iff (!rst_n)
      sweep_active && ((u_venue_state.stale & ~stale_before) != '0));

  // COMMIT_PENDING waits only for beats held at a stalled port
  cp_commit_pending_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_csr.commit_pending && (u_csr.older_ops == '0) && (u_csr.older_beats != '0)
      && egress_tvalid && !egress_tready);

  // Ingress lanes
  venue_mask_t reject_symbol_range;
  venue_mask_t reject_own_cross;
  venue_mask_t reject_sequence_behind;
  venue_mask_t gap_after_drop;
  venue_mask_t gap_after_sequence_gap;
  venue_mask_t heartbeat;
  venue_mask_t resync;
  venue_mask_t spill_wait;
  venue_mask_t pool_at_limit;
  venue_mask_t drop;

  for (genvar venue = 0; venue < NUM_VENUES; venue++) begin : g_lane
    logic out_of_range;
    logic own_cross;
    logic note_from_drop;
    logic note_from_ahead;
    logic marked;

    // Keep the reasons that the lane folds into one flag
    always_ff @(posedge clk) begin
      out_of_range <= !u_ingress.g_venue[venue].u_lane.in_range;
      own_cross <= u_ingress.g_venue[venue].u_lane.crossed;
    end

    // Remember what set the gap note of the next stored entry
    always_ff @(posedge clk) begin
      if (!rst_n || u_ingress.g_venue[venue].u_lane.stored) begin
        note_from_drop  <= 1'b0;
        note_from_ahead <= 1'b0;
      end else begin
        note_from_drop <= note_from_drop || u_ingress.g_venue[venue].u_lane.drop;
        note_from_ahead <= note_from_ahead || u_ingress.g_venue[venue].u_lane.place_gap_ahead;
      end
    end

    assign marked = u_ingress.g_venue[venue].u_lane.stored
        && u_ingress.g_venue[venue].u_lane.marked_entry.gap;

    assign reject_symbol_range[venue] = u_ingress.g_venue[venue].u_lane.place_reject
        && !u_ingress.g_venue[venue].u_lane.behind && out_of_range;
    assign reject_own_cross[venue] = u_ingress.g_venue[venue].u_lane.place_reject
        && !u_ingress.g_venue[venue].u_lane.behind && !out_of_range && own_cross;
    assign reject_sequence_behind[venue] = u_ingress.g_venue[venue].u_lane.place_reject
        && u_ingress.g_venue[venue].u_lane.behind;
    assign gap_after_drop[venue] = marked && note_from_drop;
    assign gap_after_sequence_gap[venue] = marked
        && (note_from_ahead || u_ingress.g_venue[venue].u_lane.place_gap_ahead);
    assign heartbeat[venue] = u_ingress.g_venue[venue].u_lane.place_heartbeat;
    assign resync[venue] = u_ingress.g_venue[venue].u_lane.resynced;
    assign spill_wait[venue] = u_ingress.g_venue[venue].u_lane.spill_valid
        && !u_ingress.g_venue[venue].u_lane.spill_grant;
    assign pool_at_limit[venue] = u_ingress.g_venue[venue].u_lane.place_request
        && !u_ingress.g_venue[venue].u_lane.write_valid
        && !u_ingress.g_venue[venue].u_lane.under_limit;
    assign drop[venue] = u_ingress.g_venue[venue].u_lane.drop;
  end

  cp_reject_symbol_range :
  cover property (@(posedge clk) disable iff (!rst_n) reject_symbol_range != '0);

  cp_reject_own_cross :
  cover property (@(posedge clk) disable iff (!rst_n) reject_own_cross != '0);

  cp_reject_sequence_behind :
  cover property (@(posedge clk) disable iff (!rst_n) reject_sequence_behind != '0);

  cp_gap_after_drop : cover property (@(posedge clk) disable iff (!rst_n) gap_after_drop != '0);

  cp_gap_after_sequence_gap :
  cover property (@(posedge clk) disable iff (!rst_n) gap_after_sequence_gap != '0);

  cp_heartbeat : cover property (@(posedge clk) disable iff (!rst_n) heartbeat != '0);

  cp_resync : cover property (@(posedge clk) disable iff (!rst_n) resync != '0);

  // Pool
  cp_spill_wait : cover property (@(posedge clk) disable iff (!rst_n) spill_wait != '0);

  // An entry that finds the venue's pool share used up is dropped
  cp_pool_at_limit : cover property (@(posedge clk) disable iff (!rst_n) pool_at_limit != '0);

  cp_pool_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_ingress.u_pool.free_list_empty && !u_ingress.u_pool.free_pending_valid);

  cp_drop : cover property (@(posedge clk) disable iff (!rst_n) drop != '0);

  cp_free_list_empty_handover :
  cover property (@(posedge clk) disable iff (!rst_n) u_ingress.u_pool.free_bypass);

  cp_link_bypass : cover property (@(posedge clk) disable iff (!rst_n) u_ingress.u_pool.link_bypass);

  // Overflow path shortened at an arrival gap
  cp_spill_move : cover property (@(posedge clk) disable iff (!rst_n) u_ingress.spill_move != '0);

  cp_forward_land : cover property (@(posedge clk) disable iff (!rst_n) u_ingress.u_pool.forward_valid);

  // Sequencer grants
  venue_t spare_venue;
  logic [NUM_VENUES-1:0] has_credit;

  assign spare_venue = u_sequencer.spare_root_token.venue;
  assign has_credit = u_sequencer.has_credit;

  cp_grant_credit_root :
  cover property (@(posedge clk) disable iff (!rst_n) u_sequencer.credit_root_pop);

  cp_grant_spare_root :
  cover property (@(posedge clk) disable iff (!rst_n) u_sequencer.spare_root_pop);

  cp_out_of_credit_spare :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_sequencer.spare_root_pop && !has_credit[spare_venue]);

  // Spare root held back in a live slot
  cp_spare_root_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_sequencer.u_issue.live_slot && u_sequencer.spare_root_valid && !u_sequencer.spare_root_ready);

  cp_sweep_slot : cover property (@(posedge clk) disable iff (!rst_n) u_sequencer.u_issue.sweep_slot);

  // Lone-head pass, as flagged by each node checker
  function automatic logic floor_pass(logic pop, stamp_t key, logic sibling_valid,
                                      logic sibling_pending, stamp_t sibling_floor);
    return pop && !sibling_valid && sibling_pending && stamp_before(key, sibling_floor);
  endfunction

  logic [NUM_VENUES-1:1] credit_pass;
  logic [NUM_VENUES-1:1] spare_pass;
  logic [NUM_VENUES-1:1] credit_floor_pass;
  logic [NUM_VENUES-1:1] spare_floor_pass;
  logic [NUM_VENUES-1:1] credit_open_pass;
  logic [NUM_VENUES-1:1] spare_open_pass;

  for (genvar node = 1; node < NUM_VENUES; node++) begin : g_node
    assign credit_pass[node] = u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.lone_pass;
    assign spare_pass[node] = u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.lone_pass;

    // Pass while the sibling has tokens climbing and its floor is later than the head
    assign credit_floor_pass[node] = floor_pass(
        u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.left_pop,
        u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.left_token.key,
        u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.right_valid,
        u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.right_pending,
        u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.right_floor_q
    ) || floor_pass(
        u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.right_pop,
        u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.right_token.key,
        u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.left_valid,
        u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.left_pending,
        u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.left_floor_q
    );
    assign spare_floor_pass[node] = floor_pass(
        u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.left_pop,
        u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.left_token.key,
        u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.right_valid,
        u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.right_pending,
        u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.right_floor_q
    ) || floor_pass(
        u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.right_pop,
        u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.right_token.key,
        u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.left_valid,
        u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.left_pending,
        u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.left_floor_q
    );

    // Right head passing an open left floor equal to its key
    assign credit_open_pass[node] = u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.right_pop
        && !u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.left_valid
        && u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.left_pending
        && u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.left_open_q
        && (u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.right_token.key
            == u_sequencer.u_credit_tree.g_node[node].u_node.u_node_chk.left_floor_q);
    assign spare_open_pass[node] = u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.right_pop
        && !u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.left_valid
        && u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.left_pending
        && u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.left_open_q
        && (u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.right_token.key
            == u_sequencer.u_spare_tree.g_node[node].u_node.u_node_chk.left_floor_q);
  end

  cp_lone_head_pass :
  cover property (@(posedge clk) disable iff (!rst_n) (credit_pass != '0) || (spare_pass != '0));

  cp_lone_head_floor_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      (credit_floor_pass != '0) || (spare_floor_pass != '0));

  cp_lone_head_open_floor_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      (credit_open_pass != '0) || (spare_open_pass != '0));

  // Egress
  // The FIFO counts as full at EGRESS_DEPTH beats held, the most that the
  // egress credit allows apart from the beat being written.
  localparam int HELD_W = $clog2(EGRESS_DEPTH + 8);

  logic [HELD_W-1:0] fifo_held;
  logic issue_waiting;

  assign fifo_held = HELD_W'(u_publisher.u_egress_fifo.ram_count)
      + HELD_W'(u_publisher.u_egress_fifo.head_count)
      + HELD_W'(u_publisher.u_egress_fifo.pending_count);
  assign issue_waiting = u_sequencer.u_issue.credit_root_valid || u_sequencer.u_issue.spare_root_valid;

  cp_egress_full_flood :
  cover property (@(posedge clk) disable iff (!rst_n)
      egress_tvalid && !egress_tready && (venue_tvalid != '0)
      && (fifo_held >= HELD_W'(EGRESS_DEPTH)));

  cp_fifo_bypass : cover property (@(posedge clk) disable iff (!rst_n) u_publisher.u_egress_fifo.bypass);

  cp_egress_credit_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      !u_sequencer.u_issue.init_active && !u_sequencer.u_issue.slot && issue_waiting);

  // Register accesses by decoded name
  register_e read_name;
  register_e write_name;

  assign read_name  = u_csr.read_decoded.name;
  assign write_name = u_csr.write_decoded.name;

  covergroup cg_register @(posedge clk);
    cp_reg_read : coverpoint read_name iff (rst_n && u_csr.read_pending) {
      bins REG_ID = {REG_ID};
      bins REG_BUILD = {REG_BUILD};
      bins REG_COMMIT = {REG_COMMIT};
      bins REG_STATUS = {REG_STATUS};
      bins REG_EPOCH = {REG_EPOCH};
      bins REG_HALT = {REG_HALT};
      bins REG_STALE = {REG_STALE};
      bins REG_GAP = {REG_GAP};
      bins REG_COMMIT_ERROR = {REG_COMMIT_ERROR};
      bins REG_RESYNC = {REG_RESYNC};
      bins REG_OUT_SEQ_LO = {REG_OUT_SEQ_LO};
      bins REG_OUT_SEQ_HI = {REG_OUT_SEQ_HI};
      bins REG_COUNTER_CLEAR = {REG_COUNTER_CLEAR};
      bins REG_VENUE_MASK = {REG_VENUE_MASK};
      bins REG_TIE_RULE = {REG_TIE_RULE};
      bins REG_STALE_TIMEOUT = {REG_STALE_TIMEOUT};
      bins REG_RANK = {REG_RANK};
      bins REG_SHARE = {REG_SHARE};
      bins REG_CREDIT_MAX = {REG_CREDIT_MAX};
      bins REG_POOL_LIMIT = {REG_POOL_LIMIT};
      bins REG_COUNTER = {REG_COUNTER};
    }
    cp_reg_write : coverpoint write_name iff (rst_n && u_csr.write_go) {
      bins REG_COMMIT = {REG_COMMIT};
      bins REG_HALT = {REG_HALT};
      bins REG_GAP = {REG_GAP};
      bins REG_COMMIT_ERROR = {REG_COMMIT_ERROR};
      bins REG_RESYNC = {REG_RESYNC};
      bins REG_COUNTER_CLEAR = {REG_COUNTER_CLEAR};
      bins REG_VENUE_MASK = {REG_VENUE_MASK};
      bins REG_TIE_RULE = {REG_TIE_RULE};
      bins REG_STALE_TIMEOUT = {REG_STALE_TIMEOUT};
      bins REG_RANK = {REG_RANK};
      bins REG_SHARE = {REG_SHARE};
      bins REG_CREDIT_MAX = {REG_CREDIT_MAX};
      bins REG_POOL_LIMIT = {REG_POOL_LIMIT};
    }
  endgroup

  cg_register registers = new();

endmodule

bind gz_nbbo_top gz_cover_chk #(
    .BUILD(BUILD)
) u_gz_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .venue_tvalid(venue_tvalid),
    .egress_tvalid(egress_tvalid),
    .egress_tready(egress_tready),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_arvalid(s_axil_arvalid)
);
