// Splitter message assembly

module gz_feed_split_assemble #(
    parameter  int QUEUE_DEPTH = 4,
    localparam int SLOT_W      = 4,
    localparam int LANE_W      = $clog2(gz_feed_pkg::KEEP_W),
    localparam int QUEUE_W     = $clog2(QUEUE_DEPTH),
    localparam int FILL_W      = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Parsed word
    input gz_feed_pkg::word_t word,
    input logic continue_valid,
    input logic [SLOT_W-1:0] continue_slot,
    input logic [LANE_W-1:0] continue_rotate,
    input logic start_valid,
    input logic [LANE_W-1:0] start_rotate,

    // Event to queue
    input logic push,
    input gz_feed_pkg::event_kind_e push_kind,
    input gz_feed_pkg::seq_t push_sequence,
    input gz_feed_pkg::length_t push_length,
    input gz_feed_pkg::stamp_t push_time,

    // Stream head
    output logic head_valid,
    input logic head_ready,
    output gz_feed_pkg::stream_event_t head,
    output logic [FILL_W-1:0] fill
);
  import gz_feed_pkg::*;

  localparam int SLOTS = MAX_MESSAGE / KEEP_W;

  typedef logic [KEEP_W-1:0][7:0] lanes_t;
  typedef logic [SLOTS-1:0][KEEP_W-1:0][7:0] message_lanes_t;

  if (QUEUE_DEPTH != 2 ** QUEUE_W) begin : g_depth_error
    $error("gz_feed_split_assemble: QUEUE_DEPTH must be a power of two");
  end

  lanes_t continue_lanes;
  lanes_t start_lanes;
  message_lanes_t gather;
  message_lanes_t gather_next;
  message_lanes_t completed;
  message_data_t completed_data;

  stream_event_t queue[QUEUE_DEPTH];
  logic [QUEUE_W-1:0] write_pointer;
  logic [QUEUE_W-1:0] read_pointer;
  logic pop;

  // Front entry's kind, number and length in registers
  event_kind_e head_kind;
  seq_t head_sequence;
  length_t head_length;
  logic [QUEUE_W-1:0] second_pointer;
  event_kind_e stay_kind;
  seq_t stay_sequence;
  length_t stay_length;
  event_kind_e step_kind;
  seq_t step_sequence;
  length_t step_length;

  // Rotate each record's first data byte to lane 0
  assign continue_lanes = lanes_t'({word, word} >> {continue_rotate, 3'b000});
  assign start_lanes = lanes_t'({word, word} >> {start_rotate, 3'b000});

  // Merge the word into its slot and the upper lanes of the slot before
  always_comb begin
    completed = gather;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < KEEP_W; lane++) begin
        if ((SLOT_W'(slot) == continue_slot && lane < KEEP_W - int'(continue_rotate))
            || (SLOT_W'(slot + 1) == continue_slot && lane >= KEEP_W - int'(continue_rotate))) begin
          completed[slot][lane] = continue_lanes[lane];
        end
      end
    end
  end

  // Keep the bytes of the message length only
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < KEEP_W; lane++) begin
        completed_data[(slot*KEEP_W+lane)*8+:8] =
            (slot * KEEP_W + lane < int'(push_length)) ? completed[slot][lane] : 8'h00;
      end
    end
  end

  // Start the next record in slot 0
  always_comb begin
    gather_next = continue_valid ? completed : gather;
    if (start_valid) begin
      for (int lane = 0; lane < KEEP_W; lane++) begin
        if (lane < KEEP_W - int'(start_rotate)) begin
          gather_next[0][lane] = start_lanes[lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    gather <= gather_next;
  end

  // Queue the events
  assign pop = head_valid && head_ready;
  assign head_valid = (fill != '0);

  always_comb begin
    head = queue[read_pointer];
    head.kind = head_kind;
    head.sequence_number = head_sequence;
    head.length = head_length;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_pointer <= '0;
      read_pointer <= '0;
      fill <= '0;
    end else begin
      write_pointer <= write_pointer + QUEUE_W'(push);
      read_pointer <= read_pointer + QUEUE_W'(pop);
      fill <= fill + FILL_W'(push) - FILL_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue[write_pointer].kind <= push_kind;
      queue[write_pointer].sequence_number <= push_sequence;
      queue[write_pointer].length <= push_length;
      queue[write_pointer].data <= (push_kind == EVENT_MESSAGE) ? completed_data : '0;
      queue[write_pointer].receive_time <= push_time;
    end
  end

  // Refill the front kind, number and length in the cycle of each pop
  // The arbiter compares the head with E and with the other heads, so the
  // kind and number that it reads come straight from flops. The length is
  // timed with them at the port, so it is refilled the same way. The late pop
  // only picks between two values prepared from the fill. The message bytes
  // and receive time are still read through the pointer, because they feed
  // only the window's write data.
  // The kind turns to EVENT_NONE whenever the queue empties, so that the
  // arbiter can tell an arriving message from the kind alone, at the early
  // time of the head, instead of waiting for the valid.
  assign second_pointer = read_pointer + 1'b1;
  assign stay_kind = (fill != '0) ? head_kind : push ? push_kind : EVENT_NONE;
  assign stay_sequence = (fill == '0) ? push_sequence : head_sequence;
  assign step_kind = (fill != FILL_W'(1)) ? queue[second_pointer].kind : push ? push_kind : EVENT_NONE;
  assign step_sequence = (fill == FILL_W'(1)) ? push_sequence : queue[second_pointer].sequence_number;
  assign stay_length = (fill == '0) ? push_length : head_length;
  assign step_length = (fill == FILL_W'(1)) ? push_length : queue[second_pointer].length;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_kind <= EVENT_NONE;
    end else begin
      head_kind <= pop ? step_kind : stay_kind;
    end
  end

  always_ff @(posedge clk) begin
    head_sequence <= pop ? step_sequence : stay_sequence;
    head_length   <= pop ? step_length : stay_length;
  end

endmodule
