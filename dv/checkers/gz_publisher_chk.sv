// Publisher checker

module gz_publisher_chk #(
    parameter int NUM_SYMBOLS = gz_pkg::NUM_SYMBOLS,
    parameter int EGRESS_DEPTH = gz_pkg::EGRESS_DEPTH,
    parameter int RESULT_W = gz_pkg::NBBO_RESULT_W,
    parameter int EGRESS_W = gz_pkg::NBBO_BEAT_W,
    parameter int ADDR_W = 13,
    parameter int WINDOW_DEPTH = 3,
    parameter int WRITE_COPIES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic lookup_valid,
    input logic [ADDR_W-1:0] lookup_address,
    input logic result_valid,
    input logic [ADDR_W-1:0] result_address,
    input gz_pkg::op_kind_e op_kind,
    input logic op_gap,
    input logic [RESULT_W-1:0] result,
    input logic [RESULT_W-1:0] last_value,
    input logic publish,
    input logic [WINDOW_DEPTH-1:0] forward_hit,
    input logic write_enable,
    input logic [ADDR_W-1:0] write_address,
    input logic check_valid,
    input logic check_init,
    input logic beat_valid,
    input logic egress_tvalid,
    input logic egress_tready,
    input logic [EGRESS_W-1:0] egress_tdata,
    input logic [1:0] returned,

    // Numbering and forwarding state
    input logic check_publish,
    input logic [gz_pkg::SEQ_W-1:0] sequence_counter,
    input logic [gz_pkg::SEQ_W-1:0] beat_sequence,
    input logic [WINDOW_DEPTH-1:0] forward_match,
    input logic [WINDOW_DEPTH-1:0][ADDR_W-1:0] window_address,
    input logic [RESULT_W-1:0] window_value,
    input logic [WRITE_COPIES-1:0][ADDR_W-1:0] write_address_copy,
    input logic [WRITE_COPIES-1:0][RESULT_W-1:0] write_value_copy,
    input logic [2:0] fifo_head_count,
    input logic [$clog2(EGRESS_DEPTH + 1)-1:0] fifo_ram_count,
    input logic [1:0] fifo_read_pending
);

  import gz_pkg::LOOKUP_LEAD;
  import gz_pkg::SEQ_W;
  import gz_pkg::OP_INIT;

  localparam int COUNT_W = 16;

  logic handshake;
  logic is_init;

  assign handshake = egress_tvalid && egress_tready;
  assign is_init   = op_kind == OP_INIT;

  // Delay the lookup to its result
  logic [LOOKUP_LEAD-1:0] lookup_valid_pipe;
  logic [LOOKUP_LEAD-1:0][ADDR_W-1:0] lookup_address_pipe;
  logic [LOOKUP_LEAD-1:0] collision_pipe;
  logic collision;

  // A read that meets a write to its word returns corrupt data
  assign collision = lookup_valid && write_enable && (write_address == lookup_address);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_pipe <= '0;
      collision_pipe <= '0;
    end else begin
      lookup_valid_pipe <= {lookup_valid_pipe[LOOKUP_LEAD-2:0], lookup_valid};
      collision_pipe <= {collision_pipe[LOOKUP_LEAD-2:0], collision};
    end
  end

  always_ff @(posedge clk) begin
    lookup_address_pipe[0] <= lookup_address;
    for (int stage = 1; stage < LOOKUP_LEAD; stage++) begin
      lookup_address_pipe[stage] <= lookup_address_pipe[stage-1];
    end
  end

  // Shadow of the last published result per symbol
  // A symbol is known once an init op has cleared it after reset, because
  // the last-value RAM powers up with random contents.
  logic [RESULT_W-1:0] shadow[NUM_SYMBOLS];
  logic [NUM_SYMBOLS-1:0] known;
  logic expected_publish;

  // Keep the looked-up words as signals of their own. Verilator otherwise
  // folds the lookups into the assertions and copies both whole arrays in
  // every cycle to sample them.
  logic [RESULT_W-1:0] shadow_word  /* verilator public_flat_rd */;
  logic known_word  /* verilator public_flat_rd */;

  assign shadow_word = shadow[result_address];
  assign known_word = known[result_address];
  assign expected_publish = result_valid && !is_init && ((result != shadow_word) || op_gap);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known <= '0;
    end else if (result_valid && is_init) begin
      known[result_address] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid && is_init) begin
      shadow[result_address] <= '0;
    end else if (publish) begin
      shadow[result_address] <= result;
    end
  end

  // Track output sequence numbers
  logic [SEQ_W-1:0] expected_sequence;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_sequence <= '0;
    end else if (handshake) begin
      expected_sequence <= expected_sequence + 1'b1;
    end
  end

  // Track credits owed and beats held
  logic [COUNT_W-1:0] owed;
  logic [COUNT_W-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
      held <= '0;
    end else begin
      owed <= owed + COUNT_W'(result_valid && !is_init) - COUNT_W'(returned);
      held <= held + COUNT_W'(beat_valid) - COUNT_W'(handshake);
    end
  end

  lookup_leads_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid == lookup_valid_pipe[LOOKUP_LEAD-1]);

  lookup_matches_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      !result_valid || (result_address == lookup_address_pipe[LOOKUP_LEAD-1]));

  collision_data_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(result_valid && collision_pipe[LOOKUP_LEAD-1]) || (forward_hit != '0));

  last_value_matches_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(result_valid && known_word) || (last_value == shadow_word));

  change_check_matches_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !known_word || (publish == expected_publish));

  init_never_publishes :
  assert property (@(posedge clk) disable iff (!rst_n) !(publish && (!result_valid || is_init)));

  sequence_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      !handshake || (egress_tdata[SEQ_W-1:0] == expected_sequence));

  credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed == COUNT_W'(check_valid && !check_init) + COUNT_W'(beat_valid) + held
          + COUNT_W'(returned));

  no_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      held + COUNT_W'(beat_valid) <= COUNT_W'(EGRESS_DEPTH + 1));

  quiet_in_reset :
  assert property (@(posedge clk) rst_n || !egress_tvalid);

  // Cover the hazards
  distance_three_forward :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_valid && collision_pipe[LOOKUP_LEAD-1] && forward_hit[WINDOW_DEPTH-1]);

  gap_republished :
  cover property (@(posedge clk) disable iff (!rst_n) publish && op_gap && (result == last_value));

  // Number beats in order into the egress FIFO
  // The FIFO proof shows that beats leave in the order they enter, so this
  // numbering is what makes the numbers at the port contiguous.
  logic [COUNT_W-1:0] fifo_stored;
  logic [WINDOW_DEPTH-1:0] expected_match;

  assign fifo_stored = COUNT_W'(fifo_head_count) + COUNT_W'(fifo_ram_count)
      + COUNT_W'(fifo_read_pending[0]) + COUNT_W'(fifo_read_pending[1]);

  fifo_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) held == fifo_stored);

  beat_numbered :
  assert property (@(posedge clk) disable iff (!rst_n)
      !beat_valid || (beat_sequence == expected_sequence + SEQ_W'(held)));

  counter_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      sequence_counter == expected_sequence + SEQ_W'(held) + SEQ_W'(beat_valid));

  check_stage_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!check_publish || (check_valid && !check_init)) && (!check_init || check_valid));

  returned_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) returned != 2'd3);

  // Match the window against the op at the change check
  always_comb begin
    expected_match[0] = check_valid && (window_address[0] == result_address);
    for (int age = 1; age < WINDOW_DEPTH; age++) begin
      expected_match[age] = window_address[age] == result_address;
    end
  end

  forward_matches_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      !result_valid || (forward_match == expected_match));

  // Check the RAM write copies against the window
  // Proofs run below the size that has more than one copy.
  for (genvar copy = 0; copy < WRITE_COPIES; copy++) begin : g_copy
    write_copy_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        (write_address_copy[copy] == window_address[0])
        && (write_value_copy[copy] == window_value));
  end

endmodule

bind gz_publisher gz_publisher_chk #(
    .NUM_SYMBOLS(NUM_SYMBOLS),
    .EGRESS_DEPTH(EGRESS_DEPTH),
    .RESULT_W(RESULT_W),
    .EGRESS_W(EGRESS_W),
    .ADDR_W(ADDR_W),
    .WINDOW_DEPTH(WINDOW_DEPTH),
    .WRITE_COPIES(WRITE_COPIES)
) u_gz_publisher_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid(lookup_valid),
    .lookup_address(lookup_address),
    .result_valid(result_valid),
    .result_address(result_address),
    .op_kind(op_kind),
    .op_gap(op_gap),
    .result(result),
    .last_value(last_value),
    .publish(publish),
    .forward_hit(forward_hit),
    .write_enable(window_wrote[0]),
    .write_address(window_address[0]),
    .check_valid(check_valid),
    .check_init(check_init),
    .beat_valid(beat_valid),
    .egress_tvalid(egress_tvalid),
    .egress_tready(egress_tready),
    .egress_tdata(egress_tdata),
    .returned(returned),
    .check_publish(check_publish),
    .sequence_counter(sequence_counter),
    .beat_sequence(beat_data[SEQ_W-1:0]),
    .forward_match(forward_match),
    .window_address(window_address),
    .window_value(window_value[0]),
    .write_address_copy(write_address_copy),
    .write_value_copy(write_value_copy),
    .fifo_head_count(u_egress_fifo.head_count),
    .fifo_ram_count(u_egress_fifo.ram_count),
    .fifo_read_pending(u_egress_fifo.read_pending)
);
