// Packet splitter checker

module gz_feed_split_chk #(
    parameter int QUEUE_DEPTH = 4,
    localparam int FILL_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Payload side
    input logic payload_valid,
    input logic payload_ready,
    input logic payload_skip,
    input logic payload_last,
    input logic word_take,
    input logic word_last,

    // Stream side
    input logic stream_valid,
    input logic stream_ready,
    input gz_feed_pkg::stream_event_t stream_head,

    // Counter events
    input logic malformed,
    input logic skipped,
    input logic heartbeat,
    input logic end_packet,

    // Internals
    input logic header_valid,
    input gz_feed_pkg::seq_t header_sequence,
    input logic push,
    input gz_feed_pkg::event_kind_e push_kind,
    input gz_feed_pkg::seq_t push_sequence,
    input gz_feed_pkg::length_t push_length,
    input logic [FILL_W-1:0] fill
);
  import gz_feed_pkg::*;

  int unsigned failures;
  seq_t next_number;
  logic numbered;

  // Events pushed and not yet taken, in order
  event_kind_e pushed_kind[QUEUE_DEPTH+1];
  seq_t pushed_sequence[QUEUE_DEPTH+1];
  length_t pushed_length[QUEUE_DEPTH+1];
  int unsigned pushed_first;
  int unsigned pushed_count;

  initial failures = 0;

  // Track the number the next message of the packet must carry
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      numbered <= 1'b0;
    end else if (header_valid) begin
      numbered <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (header_valid) begin
      next_number <= header_sequence;
    end else if (push && push_kind == EVENT_MESSAGE) begin
      next_number <= next_number + 1'b1;
    end
  end

  // Follow the queue from its pushes
  always_ff @(posedge clk) begin
    int unsigned pushed_slot;
    if (!rst_n || !enable) begin
      pushed_first <= 0;
      pushed_count <= 0;
    end else begin
      pushed_slot = (pushed_first + pushed_count) % (QUEUE_DEPTH + 1);
      if (push) begin
        pushed_kind[pushed_slot] <= push_kind;
        pushed_sequence[pushed_slot] <= push_sequence;
        pushed_length[pushed_slot] <= push_length;
      end
      if (stream_valid && stream_ready) begin
        pushed_first <= (pushed_first + 1) % (QUEUE_DEPTH + 1);
      end
      pushed_count <= pushed_count + int'(push) - int'(stream_valid && stream_ready);
    end
  end

  // Each property is disabled on the sampled rst_n. The current value, which
  // disable iff reads, is already high at the edge that ends a reset and
  // would let that edge judge the reset cycle.

  // Payload handshake
  a_skip_with_transfer :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      payload_skip |-> payload_valid && payload_ready)
  else begin
    failures++;
    $error("payload skip without valid and ready");
  end

  a_skip_while_disabled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !enable && payload_valid |-> payload_ready && payload_skip)
  else begin
    failures++;
    $error("payload word not dropped while disabled");
  end

  a_last_word :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      word_take |-> payload_last == word_last)
  else begin
    failures++;
    $error("payload last flag disagrees with the payload length");
  end

  // Stream handshake
  a_head_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      stream_valid && !stream_ready |=> !enable || (stream_valid && $stable(
      stream_head
  )))
  else begin
    failures++;
    $error("stream head changed or withdrawn before ready");
  end

  a_head_none :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      enable && !stream_valid |-> stream_head.kind == EVENT_NONE)
  else begin
    failures++;
    $error("empty stream head of kind %0d", stream_head.kind);
  end

  a_head_length :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      stream_valid && stream_head.kind == EVENT_MESSAGE |->
      stream_head.length >= length_t'(MIN_MESSAGE) && stream_head.length <= length_t'(MAX_MESSAGE))
  else begin
    failures++;
    $error("stream message length %0d outside %0d to %0d", stream_head.length, MIN_MESSAGE,
           MAX_MESSAGE);
  end

  a_head_kind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      stream_valid |-> stream_head.kind inside {EVENT_MESSAGE, EVENT_HEARTBEAT, EVENT_END_OF_SESSION})
  else begin
    failures++;
    $error("stream head of unknown kind");
  end

  a_head_padding :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      stream_valid |-> (stream_head.data >> (8 * int'(stream_head.length))) == '0)
  else begin
    failures++;
    $error("stream head bytes beyond its length are not zero");
  end

  // Nothing while disabled
  a_quiet_while_disabled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !enable |-> !stream_valid && !malformed && !skipped && !heartbeat && !end_packet)
  else begin
    failures++;
    $error("stream head or counter event while disabled");
  end

  // One verdict per packet event
  a_one_verdict :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(malformed && skipped))
  else begin
    failures++;
    $error("packet counted both malformed and skipped");
  end

  // Message numbers rise by one within a packet
  a_number_step :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      push && push_kind == EVENT_MESSAGE |-> numbered && !header_valid && push_sequence == next_number)
  else begin
    failures++;
    $error("message number %0d where %0d was due", push_sequence, next_number);
  end

  // Event queue
  a_queue_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || !enable)
      push |-> (int'(fill) < QUEUE_DEPTH) || (stream_valid && stream_ready))
  else begin
    failures++;
    $error("event queue written while full");
  end

  a_head_present :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || !enable)
      stream_valid == (pushed_count != 0))
  else begin
    failures++;
    $error("stream head valid is %0b with %0d events queued", stream_valid, pushed_count);
  end

  a_head_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || !enable)
      stream_valid |-> stream_head.kind == pushed_kind[pushed_first]
      && stream_head.sequence_number == pushed_sequence[pushed_first]
      && stream_head.length == pushed_length[pushed_first])
  else begin
    failures++;
    $error("stream head %0d is not the event %0d pushed first", stream_head.sequence_number,
           pushed_sequence[pushed_first]);
  end

  a_queue_fill :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) int'(fill) <= QUEUE_DEPTH)
  else begin
    failures++;
    $error("event queue fill %0d above its depth", fill);
  end

endmodule

bind gz_feed_split gz_feed_split_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_split_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(config_bus.settings.enable),
    .payload_valid(payload.valid),
    .payload_ready(payload.ready),
    .payload_skip(payload.skip),
    .payload_last(payload.last),
    .word_take(take),
    .word_last(header_short || (!idle && last)),
    .stream_valid(stream.valid),
    .stream_ready(stream.ready),
    .stream_head(stream.head),
    .malformed(events.malformed),
    .skipped(events.skipped),
    .heartbeat(events.heartbeat),
    .end_packet(events.end_packet),
    .header_valid(walked_valid && walked_header),
    .header_sequence(walked_sequence),
    .push(push),
    .push_kind(push_kind),
    .push_sequence(push_sequence),
    .push_length(push_length),
    .fill(fill)
);
