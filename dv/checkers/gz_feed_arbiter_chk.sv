// Stream arbiter checker

module gz_feed_arbiter_chk #(
    parameter int WINDOW = gz_feed_pkg::WINDOW
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Heads
    input logic [gz_feed_pkg::NUM_INPUTS-1:0] head_valid,
    input logic [gz_feed_pkg::NUM_INPUTS-1:0] head_ready,
    input logic [gz_feed_pkg::NUM_INPUTS-1:0] message_kind,
    input logic [gz_feed_pkg::NUM_INPUTS-1:0] taken,
    input logic [gz_feed_pkg::NUM_INPUTS-1:0] duplicate,
    input logic [gz_feed_pkg::NUM_INPUTS-1:0] held,

    // Window side
    input logic take_valid,
    input gz_feed_pkg::seq_t take_sequence,
    input logic started,
    input logic hold,
    input gz_feed_pkg::seq_t expected,
    input gz_feed_pkg::seq_t expected_next,
    input gz_feed_pkg::seq_t expected_next_limit,
    input gz_feed_pkg::seq_t highest,
    input logic held_valid,
    input gz_feed_pkg::seq_t held_sequence,
    input logic end_valid,
    input gz_feed_pkg::seq_t end_sequence,
    input logic end_seen,
    input gz_feed_pkg::seq_t end_seen_sequence
);
  import gz_feed_pkg::*;

  int unsigned failures;

  initial failures = 0;

  // Each property is disabled on the sampled rst_n. The current value, which
  // disable iff reads, is already high at the edge that ends a reset and
  // would let that edge judge the reset cycle.

  a_message_kind_valid :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      enable |-> (message_kind & ~head_valid) == '0)
  else begin
    failures++;
    $error("message kind on an empty stream");
  end

  a_one_take :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $onehot0(taken) && (take_valid == |taken))
  else begin
    failures++;
    $error("more than one message taken in a cycle");
  end

  a_take_in_window :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      take_valid |-> take_sequence >= expected_next && take_sequence < expected_next_limit)
  else begin
    failures++;
    $error("message %0d taken outside [%0d, %0d)", take_sequence, expected_next,
           expected_next_limit);
  end

  a_limit_is_window :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      started && !hold |-> expected_next_limit == expected_next + seq_t'(WINDOW))
  else begin
    failures++;
    $error("window limit is not E + WINDOW");
  end

  a_frozen :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      enable && started && hold |-> !take_valid && duplicate == '0 && held == '0 && head_ready == '0)
  else begin
    failures++;
    $error("arbiter acts while the window holds it frozen");
  end

  // A held commit waits at most once for each input only while no head leaves
  a_frozen_heads_stay :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      enable && started && hold |=> !(enable && hold) || ($past(
      head_valid
  ) & ~head_valid) == '0)
  else begin
    failures++;
    $error("a stream head left while the arbiter was frozen");
  end

  a_highest_not_below_expected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) started |-> highest >= expected)
  else begin
    failures++;
    $error("H %0d below E %0d", highest, expected);
  end

  a_no_take_disabled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !enable |-> !take_valid && taken == '0 && duplicate == '0)
  else begin
    failures++;
    $error("message taken or counted while disabled");
  end

  a_no_take_before_start :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !started |-> !take_valid)
  else begin
    failures++;
    $error("message taken before the start");
  end

  a_taken_has_head :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      ((taken | duplicate) & ~(head_valid & head_ready)) == '0)
  else begin
    failures++;
    $error("take or drop without a head handshake");
  end

  a_take_or_drop :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (taken & duplicate) == '0 && (held & head_ready) == '0)
  else begin
    failures++;
    $error("a head both taken and dropped, or held and accepted");
  end

  a_held_raises_highest :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      held_valid |-> highest > held_sequence)
  else begin
    failures++;
    $error("held message %0d not below H %0d", held_sequence, highest);
  end

  a_end_not_below_expected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      started && end_valid |-> expected <= end_sequence)
  else begin
    failures++;
    $error("E %0d passed the end number %0d", expected, end_sequence);
  end

  a_take_below_end :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      take_valid && end_valid |-> take_sequence < end_sequence)
  else begin
    failures++;
    $error("message %0d taken at or above the end number", take_sequence);
  end

  a_no_message_beside_end :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      end_seen |-> !take_valid && duplicate == '0 && held == '0)
  else begin
    failures++;
    $error("message head handled beside end of session %0d", end_seen_sequence);
  end

endmodule

bind gz_feed_arbiter gz_feed_arbiter_chk #(
    .WINDOW(WINDOW)
) u_arbiter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(config_bus.settings.enable),
    .head_valid(head_valid),
    .head_ready(head_ready),
    .message_kind(message_kind),
    .taken(taken),
    .duplicate(duplicate),
    .held(held),
    .take_valid(window.take_valid),
    .take_sequence(window.take_sequence),
    .started(window.started),
    .hold(window.hold),
    .expected(window.expected),
    .expected_next(window.expected_next),
    .expected_next_limit(window.expected_next_limit),
    .highest(highest_q),
    .held_valid(held_valid_q),
    .held_sequence(held_sequence_q),
    .end_valid(end_known_q),
    .end_sequence(end_sequence_q),
    .end_seen(end_seen),
    .end_seen_sequence(end_seen_sequence)
);
