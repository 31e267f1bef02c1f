// Frame receiver checker

module gz_feed_rx_chk (
    input logic clk,
    input logic rst_n,

    // Frame input
    input logic s_tvalid,
    input logic s_tready,
    input logic s_tlast,

    // Buffer side
    input logic word_valid,
    input logic word_first,
    input logic word_last,
    input gz_feed_pkg::frame_end_t frame_end,

    // Counter events
    input logic frame_done,
    input gz_feed_pkg::verdict_e verdict,
    input gz_feed_pkg::stamp_t receive_time
);
  import gz_feed_pkg::*;

  localparam int BUDGET = 3;

  int unsigned failures;

  logic take;
  logic discarding;
  logic frame_open;
  logic [BUDGET-1:0] ended;
  logic words_open;
  logic words_sent;

  initial failures = 0;

  assign take = s_tvalid && s_tready;

  // Follow frames at the input
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discarding <= 1'b1;
      frame_open <= 1'b0;
      ended <= '0;
    end else begin
      if (take) begin
        frame_open <= !s_tlast;
        if (s_tlast) begin
          discarding <= 1'b0;
        end
      end
      ended <= {ended[BUDGET-2:0], take && s_tlast && !discarding};
    end
  end

  // Follow the word stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_open <= 1'b0;
      words_sent <= 1'b0;
    end else begin
      if (word_valid) begin
        words_open <= !word_last;
      end
      if (frame_done) begin
        words_sent <= 1'b0;
      end else if (word_valid) begin
        words_sent <= 1'b1;
      end
    end
  end

  // Ready outside reset only
  a_ready_follows_reset :
  assert property (@(posedge clk) s_tready == rst_n)
  else begin
    failures++;
    $error("s_tready %0b with rst_n %0b", s_tready, rst_n);
  end

  // Each property is disabled on the sampled rst_n. The current value, which
  // disable iff reads, is already high at the edge that ends a reset and
  // would let that edge judge the reset cycle.

  // One verdict per frame, within the budget
  a_verdict_per_frame :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) frame_done == ended[BUDGET-1])
  else begin
    failures++;
    $error("frame_done %0b, %0d cycles after a last beat %0b", frame_done, BUDGET, ended[BUDGET-1]);
  end

  a_verdict_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) frame_done |-> !$isunknown(
      verdict
  ) && !$isunknown(
      receive_time
  ))
  else begin
    failures++;
    $error("frame_done with an unknown verdict or time");
  end

  // Frame end rides with the last word
  a_last_word_has_verdict :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      word_valid && word_last |-> frame_done
      && (frame_end.verdict == verdict) && (frame_end.receive_time == receive_time))
  else begin
    failures++;
    $error("last word without its frame end");
  end

  a_first_opens :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      word_valid |-> (word_first == !words_open))
  else begin
    failures++;
    $error("word_first %0b while a frame is %0s", word_first, words_open ? "open" : "closed");
  end

  a_done_closes :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      frame_done && (words_open || words_sent)
      |-> word_valid && word_last)
  else begin
    failures++;
    $error("frame_done while the frame's words are not ended");
  end

  // A frame without words was refused at its start
  a_unsent_disabled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      frame_done && !word_valid && !words_sent
      |-> verdict == VERDICT_DISABLED)
  else begin
    failures++;
    $error("frame without words ended with verdict %s", verdict.name());
  end

  // Good frames carry a whole packet header
  a_good_payload :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      frame_done && (verdict == VERDICT_GOOD)
      |-> (frame_end.payload_bytes >= FRAME_BYTES_W'(PACKET_HEADER_BYTES))
      && (frame_end.payload_offset >= OFFSET_W'(ETHERNET_HEADER_BYTES + IPV4_MIN_HEADER_BYTES
      + UDP_HEADER_BYTES)))
  else begin
    failures++;
    $error("good frame with payload %0d bytes at offset %0d", frame_end.payload_bytes,
           frame_end.payload_offset);
  end

endmodule

bind gz_feed_rx gz_feed_rx_chk u_feed_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_tvalid(s_tvalid),
    .s_tready(s_tready),
    .s_tlast(s_tlast),
    .word_valid(frame.word_valid),
    .word_first(frame.word_first),
    .word_last(frame.word_last),
    .frame_end(frame.frame_end),
    .frame_done(events.frame_done),
    .verdict(events.verdict),
    .receive_time(events.receive_time)
);
