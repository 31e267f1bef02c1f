// Sequencer formal harness

`ifndef CHECK_ORDER
`define CHECK_ORDER 1'b0
`endif
`ifndef CHECK_ISOLATION
`define CHECK_ISOLATION 1'b0
`endif
`ifndef CHECK_WORK
`define CHECK_WORK 1'b0
`endif
`ifndef CHECK_COVER
`define CHECK_COVER 1'b0
`endif

module seq_formal
  import gz_pkg::*;
(
    input logic clk,

    // Free environment choices
    input logic [3:0] arrive,
    input logic [3:0] backlog_choice,
    input logic [7:0] flood_stamp_0,
    input logic [7:0] flood_stamp_2,
    input logic [1:0] returned_choice,
    input logic sweep_choice,
    input symbol_t symbol_choice,
    input logic [3:0] clear_choice,
    input logic [SHARE_W-1:0] share_choice_0,
    input logic [SHARE_W-1:0] share_choice_1,
    input logic [SHARE_W-1:0] share_choice_2,
    input logic [SHARE_W-1:0] share_choice_3,
    input logic [CREDIT_MAX_W-1:0] credit_max_choice_0,
    input logic [CREDIT_MAX_W-1:0] credit_max_choice_1,
    input logic [CREDIT_MAX_W-1:0] credit_max_choice_2,
    input logic [CREDIT_MAX_W-1:0] credit_max_choice_3
);

  localparam int VENUES = 4;
  localparam int DEPTH = 4;
  localparam int EGRESS = 8;
  localparam int LEVELS = 2;
  localparam int NONCONFORMING = 2;
  localparam int BOUND = (LEVELS + 2) + (2 * LEVELS + 1) * NONCONFORMING;
  localparam int INIT_CYCLES = 2;

  // Reset in the first cycle
  logic reset_done = 1'b0;
  logic rst_n;
  always_ff @(posedge clk) reset_done <= 1'b1;
  assign rst_n = reset_done;

  // Time rises by one every cycle. Only its low byte can move within the
  // proof depth, so the upper bits are held at zero to keep the model small.
  logic [7:0] time_low;
  stamp_t time_ns;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_low <= '0;
    end else begin
      time_low <= time_low + 8'd1;
    end
  end

  assign time_ns = stamp_t'(time_low);

  gz_config_if config_bus ();
  gz_queue_if #(.NUM_VENUES(VENUES)) queue_bus ();
  gz_walk_if walk_bus ();
  gz_credit_if credit_bus ();
  gz_op_if op_bus ();

  gz_sequencer #(
      .NUM_VENUES(VENUES),
      .RESERVED_DEPTH(DEPTH),
      .EGRESS_DEPTH(EGRESS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .config_bus(config_bus.user),
      .queue(queue_bus.sequencer),
      .walk(walk_bus.issue),
      .credit(credit_bus.sequencer),
      .op_out(op_bus.source)
  );

  // Configuration, chosen at reset and held
  logic [VENUES-1:0][SHARE_W-1:0] share;
  logic [VENUES-1:0][CREDIT_MAX_W-1:0] credit_max;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      share <= {share_choice_3, share_choice_2, share_choice_1, share_choice_0};
      credit_max <= {credit_max_choice_3, credit_max_choice_2, credit_max_choice_1, credit_max_choice_0};
    end
  end

  always_comb begin
    config_bus.active = '0;
    for (int v = 0; v < VENUES; v++) begin
      config_bus.active.share[v] = share[v];
      config_bus.active.credit_max[v] = credit_max[v];
    end
    config_bus.epoch = '0;
    config_bus.halt = '0;
    config_bus.commit = 1'b0;
    config_bus.resync = '0;
  end

  // Venue 0 floods with share zero, venue 2 floods with a share, 1 and 3 conform
  always_comb begin
    if (rst_n) begin
      assume (share[0] == '0);
      assume (share[2] != '0);
      assume (share[1] != '0);
      assume (share[3] != '0);
      assume (32'(share[0]) + 32'(share[1]) + 32'(share[2]) + 32'(share[3]) <= SHARE_TOTAL_MAX);
      for (int v = 0; v < VENUES; v++) begin
        assume (credit_max[v] != '0);
        assume (credit_max[v] <= CREDIT_MAX_W'(DEPTH));
      end
    end
  end

  // Walker: a short init, then a sweep whenever the environment likes
  logic [1:0] init_count;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_count <= '0;
    end else if (init_count != 2'(INIT_CYCLES)) begin
      init_count <= init_count + 2'd1;
    end
  end

  assign walk_bus.init_active = rst_n && init_count != 2'(INIT_CYCLES);
  assign walk_bus.init_symbol = symbol_choice;
  assign walk_bus.sweep_active = sweep_choice;
  assign walk_bus.sweep_symbol = symbol_choice;
  assign walk_bus.effective_mask = '1;

  // Egress returns never exceed what is outstanding
  logic [7:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + 8'(credit_bus.issue) - 8'(returned_choice);
    end
  end

  assign credit_bus.returned = returned_choice;
  always_comb begin
    if (rst_n) begin
      assume (returned_choice != 2'd3);
      assume (8'(returned_choice) <= in_flight);
    end
  end

  // Reserved queues of the ingress
  stamp_t stamps[VENUES][DEPTH];
  logic [1:0] head_index[VENUES];
  logic [2:0] count[VENUES];
  logic [2:0] released[VENUES];
  stamp_t last_stamp[VENUES];
  logic [VENUES-1:0] popped;
  stamp_t arrival_stamp[VENUES];

  always_comb begin
    arrival_stamp[0] = stamp_t'(flood_stamp_0);
    arrival_stamp[1] = time_ns - 64'd3;
    arrival_stamp[2] = stamp_t'(flood_stamp_2);
    arrival_stamp[3] = time_ns - 64'd3;
  end

  for (genvar v = 0; v < VENUES; v++) begin : g_queue
    logic [1:0] release_index;
    logic [1:0] tail_index;
    assign release_index = head_index[v] + released[v][1:0];
    assign tail_index = head_index[v] + count[v][1:0];
    assign popped[v] = queue_bus.pop_valid && queue_bus.pop_venue == venue_t'(v);
    assign queue_bus.unreleased[v] = released[v] < count[v];
    assign queue_bus.release_stamp[v] = stamps[v][release_index];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_index[v] <= '0;
        count[v] <= '0;
        released[v] <= '0;
        last_stamp[v] <= '0;
      end else begin
        if (arrive[v] && count[v] < 3'(DEPTH)) begin
          stamps[v][tail_index] <= arrival_stamp[v];
          last_stamp[v] <= arrival_stamp[v];
        end
        count[v] <= count[v] + 3'(arrive[v] && count[v] < 3'(DEPTH)) - 3'(popped[v]);
        released[v] <= released[v] + 3'(queue_bus.release_take[v]) - 3'(popped[v]);
        if (popped[v]) begin
          head_index[v] <= head_index[v] + 2'd1;
        end
      end
    end
  end

  // Arrivals need three cycles of time, and flood stamps are monotonic and past
  always_comb begin
    if (rst_n) begin
      assume (time_low != 8'hFF);
      if (arrive != '0) begin
        assume (time_ns >= 64'd3);
      end
      assume (!arrive[0] || (arrival_stamp[0] <= time_ns - 64'd3 && arrival_stamp[0] >= last_stamp[0]));
      assume (!arrive[2] || (arrival_stamp[2] <= time_ns - 64'd3 && arrival_stamp[2] >= last_stamp[2]));
    end
  end

  // Conforming venues are never backlogged and always pay
  assign queue_bus.backlogged = {1'b0, backlog_choice[2], 1'b0, backlog_choice[0]};

  always_comb begin
    if (rst_n) begin
      assume (!queue_bus.release_take[1] || dut.has_credit[1]);
      assume (!queue_bus.release_take[3] || dut.has_credit[3]);
    end
  end

  // Head one cycle after the pop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_bus.head_valid <= 1'b0;
    end else begin
      queue_bus.head_valid <= queue_bus.pop_valid;
    end
    queue_bus.head_venue <= queue_bus.pop_venue;
    queue_bus.head <= '0;
    queue_bus.head.stamp <= stamps[queue_bus.pop_venue[1:0]][head_index[queue_bus.pop_venue[1:0]]];
    queue_bus.head.clear <= clear_choice[queue_bus.pop_venue[1:0]];
  end

  // Pops only take released entries
  always_ff @(posedge clk) begin
    if ((`CHECK_ORDER || `CHECK_ISOLATION) && rst_n && queue_bus.pop_valid) begin
      a_pop_released : assert (released[queue_bus.pop_venue[1:0]] != '0 && queue_bus.pop_venue < 4'(VENUES));
    end
  end

  // Time order among conforming venues
  logic order_seen;
  stamp_t order_stamp;
  venue_t order_venue;
  logic head_conforming;

  assign head_conforming = queue_bus.head_valid && (queue_bus.head_venue == 4'd1 || queue_bus.head_venue == 4'd3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_seen <= 1'b0;
    end else if (head_conforming) begin
      order_seen <= 1'b1;
      order_stamp <= queue_bus.head.stamp;
      order_venue <= queue_bus.head_venue;
    end
  end

  always_ff @(posedge clk) begin
    if (`CHECK_ORDER && rst_n && head_conforming && order_seen) begin
      a_order : assert (queue_bus.head.stamp > order_stamp ||
          (queue_bus.head.stamp == order_stamp && queue_bus.head_venue > order_venue));
    end
  end

  // Isolation: other grants between a conforming release and its grant
  logic [7:0] other_grants;
  logic [7:0] snapshot[VENUES][DEPTH];
  logic [1:0] snap_read[VENUES];
  logic [1:0] snap_write[VENUES];
  logic grant_other;

  assign grant_other = queue_bus.pop_valid && (queue_bus.pop_venue == 4'd0 || queue_bus.pop_venue == 4'd2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      other_grants <= '0;
      for (int v = 0; v < VENUES; v++) begin
        snap_read[v] <= '0;
        snap_write[v] <= '0;
      end
    end else begin
      other_grants <= other_grants + 8'(grant_other);
      for (int v = 0; v < VENUES; v++) begin
        if (queue_bus.release_take[v]) begin
          snapshot[v][snap_write[v]] <= other_grants;
          snap_write[v] <= snap_write[v] + 2'd1;
        end
        if (popped[v]) begin
          snap_read[v] <= snap_read[v] + 2'd1;
        end
      end
    end
  end

  logic [7:0] waited_1;
  logic [7:0] waited_3;
  assign waited_1 = other_grants - snapshot[1][snap_read[1]];
  assign waited_3 = other_grants - snapshot[3][snap_read[3]];

  always_ff @(posedge clk) begin
    if (`CHECK_ISOLATION && rst_n && popped[1]) begin
      a_isolation_1 : assert (waited_1 <= 8'(BOUND));
    end
    if (`CHECK_ISOLATION && rst_n && popped[3]) begin
      a_isolation_3 : assert (waited_3 <= 8'(BOUND));
    end
  end

  // Work conservation
  always_ff @(posedge clk) begin
    if (`CHECK_WORK && rst_n && dut.slot && !walk_bus.sweep_take && (dut.credit_root_valid || dut.spare_root_valid)) begin
      a_work : assert (queue_bus.pop_valid);
    end
  end

  // Reachability of the checked cases
  always_ff @(posedge clk) begin
    if (`CHECK_COVER && rst_n) begin
      c_conforming_pair : cover (head_conforming && order_seen && queue_bus.head_venue != order_venue);
      c_isolation_wait : cover (popped[1] && waited_1 >= 8'd3);
      c_spare_grant : cover (queue_bus.pop_valid && !dut.credit_root_valid);
    end
  end

endmodule
