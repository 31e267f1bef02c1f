// Egress FIFO beats in departure order

module gz_egress_fifo_layout #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 8,
    localparam int READ_LATENCY = 2,
    localparam int HEAD_DEPTH = READ_LATENCY + 2,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int SLOT_W = $clog2(HEAD_DEPTH),
    localparam int HEAD_COUNT_W = $clog2(HEAD_DEPTH + READ_LATENCY + 1),
    localparam int PLACES = DEPTH + HEAD_DEPTH + READ_LATENCY
) (
    input logic [HEAD_DEPTH-1:0][WIDTH-1:0] head_data,
    input logic [HEAD_COUNT_W-1:0] head_count,
    input logic [SLOT_W-1:0] read_slot,
    input logic [READ_LATENCY-1:0] read_pending,
    input logic [WIDTH-1:0] first_stage,
    input logic [WIDTH-1:0] read_data,
    input logic [DEPTH-1:0][WIDTH-1:0] ram_words,
    input logic [ADDR_W-1:0] read_pointer,
    input logic [COUNT_W-1:0] ram_count,
    output logic [PLACES-1:0][WIDTH-1:0] stream,
    output logic [$clog2(PLACES+1)-1:0] stored
);

  int pending_count;
  logic [WIDTH-1:0] pipe_word[READ_LATENCY];

  // Order the reads in flight, the older one lands next
  always_comb begin
    pending_count = int'(read_pending[0]) + int'(read_pending[1]);
    pipe_word[0] = read_pending[1] ? read_data : first_stage;
    pipe_word[1] = first_stage;
  end

  // Check that ring places wrap by truncation
  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("gz_egress_fifo_layout: DEPTH must be a power of two");
  end

  // Place the head buffer, the reads in flight and the RAM backlog
  always_comb begin
    for (int place = 0; place < PLACES; place++) begin
      logic [SLOT_W-1:0] head_place;
      logic [ADDR_W-1:0] ram_place;
      head_place = read_slot + SLOT_W'(place);
      ram_place = read_pointer + ADDR_W'(place) - ADDR_W'(head_count) - ADDR_W'(pending_count);
      if (place < int'(head_count)) begin
        stream[place] = head_data[head_place];
      end else if (place < int'(head_count) + pending_count) begin
        stream[place] = pipe_word[place-int'(head_count)];
      end else begin
        stream[place] = ram_words[ram_place];
      end
    end
  end

  assign stored = $bits(stored)'(int'(head_count) + pending_count + int'(ram_count));

endmodule
