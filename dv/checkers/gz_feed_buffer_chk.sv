// Frame buffer checker

module gz_feed_buffer_chk #(
    parameter int FRAME_WORDS = gz_feed_pkg::FRAME_WORDS,
    parameter int FRAME_DESCRIPTORS = gz_feed_pkg::FRAME_DESCRIPTORS,
    parameter int LARGEST_FRAME_WORDS = gz_feed_pkg::largest_frame_words(FRAME_WORDS),
    localparam int ADDRESS_W = $clog2(FRAME_WORDS),
    localparam int POINTER_W = ADDRESS_W + 1,
    localparam int HELD_W = $clog2(FRAME_DESCRIPTORS + 1),
    localparam int DESCRIPTOR_INDEX_W = (FRAME_DESCRIPTORS > 1) ? $clog2(FRAME_DESCRIPTORS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Receiver side
    input logic word_valid,
    input logic word_first,
    input logic word_last,
    input gz_feed_pkg::word_t word_data,
    input gz_feed_pkg::frame_end_t frame_end,
    input logic no_room,

    // Storage
    input logic store,
    input logic commit,
    input logic committed_good,
    input logic [POINTER_W-1:0] write_pointer,
    input logic [POINTER_W-1:0] release_pointer,
    input logic [POINTER_W-1:0] frame_start,
    input logic [HELD_W-1:0] frames_held,
    input logic release_frame,
    input logic [POINTER_W-1:0] release_to,
    input logic [HELD_W-1:0] queued,
    input logic queue_write,
    input logic fetch,
    input logic [DESCRIPTOR_INDEX_W-1:0] queue_write_index,
    input logic [DESCRIPTOR_INDEX_W-1:0] queue_read_index,
    input logic issue,
    input logic [ADDRESS_W-1:0] read_address,

    // Splitter side
    input logic valid,
    input logic ready,
    input logic first,
    input logic last,
    input logic skip,
    input gz_feed_pkg::word_t data,
    input logic [$clog2(gz_feed_pkg::KEEP_W)-1:0] offset,
    input logic [gz_feed_pkg::FRAME_BYTES_W-1:0] payload_bytes,
    input gz_feed_pkg::stamp_t receive_time
);

  localparam logic [POINTER_W-1:0] CAPACITY = POINTER_W'(FRAME_WORDS);

  int unsigned failures;

  logic [FRAME_WORDS-1:0] good_word;
  logic [POINTER_W-1:0] shadow_start;
  logic payload_open;
  logic [POINTER_W-1:0] used;

  initial failures = 0;

  assign used = write_pointer - release_pointer;

  // Mark the words of each committed frame good or bad
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      good_word <= '0;
    end else begin
      if (store) begin
        good_word[write_pointer[ADDRESS_W-1:0]] <= 1'b0;
      end
      if (commit) begin
        for (int i = 0; i < LARGEST_FRAME_WORDS; i++) begin
          if (POINTER_W'(i) < (write_pointer + POINTER_W'(store) - shadow_start)) begin
            good_word[ADDRESS_W'(shadow_start+POINTER_W'(i))] <= committed_good;
          end
        end
      end
    end
  end

  always_comb begin
    shadow_start = (word_valid && word_first) ? write_pointer : frame_start;
  end

  // Follow the payload frames
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      payload_open <= 1'b0;
    end else if (valid && ready) begin
      payload_open <= !last && !skip;
    end
  end

  // Each property is disabled on the sampled rst_n. The current value, which
  // disable iff reads, is already high at the edge that ends a reset and
  // would let that edge judge the reset cycle.

  // Storage stays inside the RAM and the frame's reservation
  a_write_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) store |-> (used < CAPACITY)
      && ((write_pointer - shadow_start) < POINTER_W'(LARGEST_FRAME_WORDS)))
  else begin
    failures++;
    $error("word stored with %0d words used, %0d into its frame", used, write_pointer - shadow_start);
  end

  a_used_bounded :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) used <= CAPACITY)
  else begin
    failures++;
    $error("%0d words used", used);
  end

  a_release_forward :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      release_frame |-> (release_to - release_pointer)
      <= used)
  else begin
    failures++;
    $error("release to %0d past the write pointer %0d", release_to, write_pointer);
  end

  // Descriptor queue
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) queue_write |-> queued < HELD_W'(
      FRAME_DESCRIPTORS))
  else begin
    failures++;
    $error("descriptor written into a full queue");
  end

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fetch |-> queued != '0)
  else begin
    failures++;
    $error("descriptor read from an empty queue");
  end

  a_queue_no_collision :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) queue_write && fetch |->
      queue_write_index != queue_read_index)
  else begin
    failures++;
    $error("descriptor %0d read and written in one cycle", queue_read_index);
  end

  a_held_bounded :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (frames_held <= HELD_W'(FRAME_DESCRIPTORS))
      && (queued <= frames_held))
  else begin
    failures++;
    $error("%0d frames held, %0d queued", frames_held, queued);
  end

  a_no_room_at_last :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      no_room |-> word_valid && word_last)
  else begin
    failures++;
    $error("no_room away from a last word");
  end

  // Reads touch only the words of good frames, never the word being written
  a_read_good_word :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) issue |-> good_word[read_address])
  else begin
    failures++;
    $error("read of word %0d, which no good frame holds", read_address);
  end

  a_read_not_written :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) issue && store |->
      read_address != write_pointer[ADDRESS_W-1:0])
  else begin
    failures++;
    $error("read and write of word %0d in one cycle", read_address);
  end

  // Payload handshake
  a_payload_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      valid && !ready |=> !enable || (valid
      && $stable(
      data
  ) && $stable(
      first
  ) && $stable(
      last
  ) && $stable(
      offset
  ) && $stable(
      payload_bytes
  ) && $stable(
      receive_time
  )))
  else begin
    failures++;
    $error("payload word changed before it was taken");
  end

  a_payload_first :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) valid |-> first == !payload_open)
  else begin
    failures++;
    $error("payload first %0b with a frame %0s", first, payload_open ? "open" : "closed");
  end

  a_payload_enabled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) valid |-> enable)
  else begin
    failures++;
    $error("payload presented while disabled");
  end

  // Expect the payload words of every good frame, in order
  // A frame is good when its verdict is, it was admitted, it fits the space
  // reserved for a largest frame, its payload is not empty and the feed stayed
  // enabled through it. A disable drops every frame held.
  localparam int LANE_W = $clog2(gz_feed_pkg::KEEP_W);

  typedef struct packed {
    gz_feed_pkg::word_t data;
    logic first;
    logic last;
    logic [LANE_W-1:0] offset;
    logic [gz_feed_pkg::FRAME_BYTES_W-1:0] payload_bytes;
    gz_feed_pkg::stamp_t receive_time;
  } expected_word_t;

  gz_feed_pkg::word_t frame_words[$];
  expected_word_t expected_words[$];
  logic frame_spoiled;
  expected_word_t expected_word;
  logic expected_valid;

  always_ff @(posedge clk) begin
    logic spoiled;
    if (!rst_n) begin
      frame_words.delete();
      expected_words.delete();
      frame_spoiled <= 1'b0;
    end else begin
      // Collect the words of the frame on the port
      spoiled = (word_first ? 1'b0 : frame_spoiled) || !enable;
      if (word_valid) begin
        if (word_first) frame_words.delete();
        frame_words.push_back(word_data);
        frame_spoiled <= spoiled && !word_last;
      end else if (!enable) begin
        frame_spoiled <= 1'b1;
      end

      // Queue the payload words of a good frame at its last word
      if (word_valid && word_last && (frame_end.verdict == gz_feed_pkg::VERDICT_GOOD) && !no_room
          && !spoiled && (frame_words.size() <= LARGEST_FRAME_WORDS)
          && (frame_end.payload_bytes != '0)) begin
        queue_payload();
      end

      // Take the word the splitter reads, and drop the rest of a skipped frame
      if (valid && ready && (expected_words.size() != 0)) begin
        while (skip && (expected_words.size() > 1) && !expected_words[0].last) begin
          void'(expected_words.pop_front());
        end
        void'(expected_words.pop_front());
      end

      if (!enable) expected_words.delete();
    end
  end

  task automatic queue_payload();
    int first_index;
    int last_index;
    first_index = int'(frame_end.payload_offset) >> LANE_W;
    last_index = (int'(frame_end.payload_offset) + int'(frame_end.payload_bytes) - 1) >> LANE_W;
    for (int index = first_index; index <= last_index; index++) begin
      expected_words.push_back('{
          data: (index < frame_words.size()) ? frame_words[index] : 'x,
          first: index == first_index,
          last: index == last_index,
          offset: frame_end.payload_offset[LANE_W-1:0],
          payload_bytes: frame_end.payload_bytes,
          receive_time: frame_end.receive_time
      });
    end
  endtask

  always_comb begin
    expected_valid = expected_words.size() != 0;
    expected_word  = expected_valid ? expected_words[0] : '0;
  end

  a_payload_expected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) valid && ready |-> expected_valid
      && (data === expected_word.data) && (first == expected_word.first)
      && (last == expected_word.last))
  else begin
    failures++;
    $error("payload word %h (first %0b, last %0b), expected %s %h (first %0b, last %0b)", data, first, last,
           expected_valid ? "word" : "no word", expected_word.data, expected_word.first,
           expected_word.last);
  end

  a_payload_frame :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      valid && ready && first |-> expected_valid
      && (offset == expected_word.offset) && (payload_bytes == expected_word.payload_bytes)
      && (receive_time == expected_word.receive_time))
  else begin
    failures++;
    $error("payload frame with offset %0d, %0d bytes, time %0d, expected %0d, %0d, %0d", offset,
           payload_bytes, receive_time, expected_word.offset, expected_word.payload_bytes,
           expected_word.receive_time);
  end

endmodule

bind gz_feed_buffer gz_feed_buffer_chk #(
    .FRAME_WORDS(FRAME_WORDS),
    .FRAME_DESCRIPTORS(FRAME_DESCRIPTORS),
    .LARGEST_FRAME_WORDS(LARGEST_FRAME_WORDS)
) u_feed_buffer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(config_bus.settings.enable),
    .word_valid(frame.word_valid),
    .word_first(frame.word_first),
    .word_last(frame.word_last),
    .word_data(frame.word_data),
    .frame_end(frame.frame_end),
    .no_room(events.no_room),
    .store(store),
    .commit(commit),
    .committed_good(committed.good),
    .write_pointer(write_pointer),
    .release_pointer(release_pointer),
    .frame_start(frame_start),
    .frames_held(frames_held),
    .release_frame(release_frame),
    .release_to(release_to),
    .queued(queued),
    .queue_write(queue_write),
    .fetch(fetch),
    .queue_write_index(queue_write_index),
    .queue_read_index(queue_read_index),
    .issue(issue),
    .read_address(source_address),
    .valid(payload.valid),
    .ready(payload.ready),
    .first(payload.first),
    .last(payload.last),
    .skip(payload.skip),
    .data(payload.data),
    .offset(payload.offset),
    .payload_bytes(payload.payload_bytes),
    .receive_time(payload.receive_time)
);
