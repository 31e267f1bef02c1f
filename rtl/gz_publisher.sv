// Result publisher

module gz_publisher #(
    parameter gz_pkg::build_e BUILD = gz_pkg::BUILD_NBBO,
    parameter int NUM_SYMBOLS = gz_pkg::NUM_SYMBOLS,
    parameter int EGRESS_DEPTH = gz_pkg::EGRESS_DEPTH,
    parameter int RESULT_W = gz_pkg::NBBO_RESULT_W,
    parameter int EGRESS_W = gz_pkg::NBBO_BEAT_W
) (
    input logic clk,
    input logic rst_n,

    gz_result_if.sink result_in,
    gz_credit_if.publisher credit,

    output logic egress_tvalid,
    input logic egress_tready,
    output logic [EGRESS_W-1:0] egress_tdata
);

  import gz_pkg::LOOKUP_LEAD;
  import gz_pkg::SEQ_W;
  import gz_pkg::NBBO_RESULT_W;
  import gz_pkg::MONTAGE_RESULT_W;
  import gz_pkg::NBBO_BEAT_W;
  import gz_pkg::MONTAGE_BEAT_W;
  import gz_pkg::OP_INIT;
  import gz_pkg::OP_SWEEP;
  import gz_pkg::OP_UPDATE;
  import gz_pkg::OP_CLEAR;
  import gz_pkg::op_kind_e;
  import gz_pkg::venue_t;
  import gz_pkg::symbol_t;
  import gz_pkg::stamp_t;
  import gz_pkg::epoch_t;
  import gz_pkg::beat_flags_t;
  import gz_pkg::nbbo_result_t;
  import gz_pkg::montage_result_t;
  import gz_pkg::nbbo_beat_t;
  import gz_pkg::montage_beat_t;

  localparam int ADDR_W = (NUM_SYMBOLS > 1) ? $clog2(NUM_SYMBOLS) : 1;

  // The write-back leaves the change check one cycle after it, and the read
  // for a later op is issued LOOKUP_LEAD cycles before its check. An op
  // therefore needs the decisions of the LOOKUP_LEAD + 1 ops before it,
  // including one whose write lands in the cycle of its own read.
  localparam int WINDOW_DEPTH = LOOKUP_LEAD + 1;

  // The nbbo beat carries only the low stamp bits
  localparam int STAMP_KEEP_W = (BUILD == gz_pkg::BUILD_NBBO) ? 16 : $bits(gz_pkg::stamp_t);

  // Copies of the last-value write port, one per 16 macro banks
  localparam int WRITE_COPIES = (NUM_SYMBOLS >= 4096) ? NUM_SYMBOLS / 2048 : 1;

  typedef logic [ADDR_W-1:0] address_t;
  typedef logic [RESULT_W-1:0] result_t;

  // Unpack the result interface
  logic lookup_valid;
  address_t lookup_address;
  logic result_valid;
  op_kind_e op_kind;
  logic op_gap;
  venue_t op_venue;
  symbol_t op_symbol;
  logic [STAMP_KEEP_W-1:0] op_stamp;
  epoch_t op_epoch;
  result_t result;
  address_t result_address;

  assign lookup_valid = result_in.lookup_valid;
  assign lookup_address = result_in.lookup_symbol[ADDR_W-1:0];
  assign result_valid = result_in.valid;
  assign op_kind = result_in.op.kind;
  assign op_gap = result_in.op.gap;
  assign op_venue = result_in.op.venue;
  assign op_symbol = result_in.op.symbol;
  assign op_stamp = result_in.op.stamp[STAMP_KEEP_W-1:0];
  assign op_epoch = result_in.op.settings.epoch;
  assign result = result_in.result;
  assign result_address = op_symbol[ADDR_W-1:0];

  // Delay the lookup address to one cycle before its check
  address_t [LOOKUP_LEAD-2:0] lookup_address_pipe;
  address_t early_address;

  always_ff @(posedge clk) begin
    lookup_address_pipe[0] <= lookup_address;
    for (int stage = 1; stage < LOOKUP_LEAD - 1; stage++) begin
      lookup_address_pipe[stage] <= lookup_address_pipe[stage-1];
    end
  end

  assign early_address = lookup_address_pipe[LOOKUP_LEAD-2];

  // Keep the last published result per symbol
  result_t ram_read_data;
  logic [WINDOW_DEPTH-1:0] window_wrote;
  address_t [WINDOW_DEPTH-1:0] window_address;
  result_t [WINDOW_DEPTH-1:0] window_value;
  address_t [WRITE_COPIES-1:0] write_address_copy;
  result_t [WRITE_COPIES-1:0] write_value_copy;

  gz_ram_1r1w #(
      .WIDTH(RESULT_W),
      .DEPTH(NUM_SYMBOLS),
      .READ_LATENCY(LOOKUP_LEAD),
      .WRITE_COPIES(WRITE_COPIES)
  ) u_last_value (
      .clk(clk),
      .write_enable(window_wrote[0]),
      .write_address(write_address_copy),
      .write_data(write_value_copy),
      .read_enable(lookup_valid),
      .read_address(lookup_address),
      .read_data(ram_read_data)
  );

  // Match addresses one cycle ahead
  // Entry 0 next cycle is the op now at the input, entry k the current entry k - 1.
  logic [WINDOW_DEPTH-1:0] forward_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_match <= '0;
    end else begin
      forward_match[0] <= result_valid && (result_address == early_address);
      for (int age = 1; age < WINDOW_DEPTH; age++) begin
        forward_match[age] <= window_address[age-1] == early_address;
      end
    end
  end

  // Forward the youngest older write
  logic [WINDOW_DEPTH-1:0] forward_hit;
  result_t last_value;

  assign forward_hit = forward_match & window_wrote;

  always_comb begin
    last_value = ram_read_data;
    for (int age = WINDOW_DEPTH - 1; age >= 0; age--) begin
      if (forward_hit[age]) begin
        last_value = window_value[age];
      end
    end
  end

  // Check for a change
  logic is_init;
  logic changed;
  logic publish;
  logic wrote;
  result_t written_value;

  assign is_init = op_kind == OP_INIT;
  assign changed = result != last_value;
  assign publish = result_valid && !is_init && (changed || op_gap);
  assign wrote = result_valid && (is_init || publish);
  assign written_value = is_init ? '0 : result;

  // Derive market flags
  logic bid_valid;
  logic ask_valid;
  logic locked;
  logic crossed;

  if (BUILD == gz_pkg::BUILD_NBBO) begin : g_nbbo_flags
    nbbo_result_t fields;

    if (RESULT_W != NBBO_RESULT_W || EGRESS_W != NBBO_BEAT_W) begin : g_width_error
      $error(
          "gz_publisher: nbbo build needs RESULT_W %0d and EGRESS_W %0d", NBBO_RESULT_W, NBBO_BEAT_W
      );
    end

    assign fields = nbbo_result_t'(result);
    assign bid_valid = fields.bid.valid;
    assign ask_valid = fields.ask.valid;
    assign locked = bid_valid && ask_valid && (fields.bid.price == fields.ask.price);
    assign crossed = bid_valid && ask_valid && (fields.bid.price > fields.ask.price);
  end else begin : g_montage_flags
    montage_result_t fields;

    if (RESULT_W != MONTAGE_RESULT_W || EGRESS_W != MONTAGE_BEAT_W) begin : g_width_error
      $error(
          "gz_publisher: montage build needs RESULT_W %0d and EGRESS_W %0d",
          MONTAGE_RESULT_W,
          MONTAGE_BEAT_W
      );
    end

    assign fields = montage_result_t'(result);
    assign bid_valid = fields.bid[0].venues != '0;
    assign ask_valid = fields.ask[0].venues != '0;
    assign locked = bid_valid && ask_valid && (fields.bid[0].price == fields.ask[0].price);
    assign crossed = bid_valid && ask_valid && (fields.bid[0].price > fields.ask[0].price);
  end

  // Collect the beat fields
  logic is_live;
  beat_flags_t flags;

  assign is_live = (op_kind == OP_UPDATE) || (op_kind == OP_CLEAR);

  always_comb begin
    flags = '0;
    flags.bid_valid = bid_valid;
    flags.ask_valid = ask_valid;
    flags.locked = locked;
    flags.crossed = crossed;
    flags.live = is_live;
    flags.sweep = op_kind == OP_SWEEP;
    flags.gap = op_gap;
  end

  // Register the check stage as window entry 0
  logic check_valid;
  logic check_init;
  logic check_publish;
  beat_flags_t check_flags;
  symbol_t check_symbol;
  venue_t check_cause_venue;
  logic [STAMP_KEEP_W-1:0] check_stamp;
  epoch_t check_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid   <= 1'b0;
      check_init    <= 1'b0;
      check_publish <= 1'b0;
      window_wrote  <= '0;
    end else begin
      check_valid   <= result_valid;
      check_init    <= result_valid && is_init;
      check_publish <= publish;
      window_wrote  <= {window_wrote[WINDOW_DEPTH-2:0], wrote};
    end
  end

  // Copy the write address and data for each group of macro banks
  // A single register bit would drive one macro in every bank. Synthesis is
  // told to keep the copies apart, because they load equal values.
  if (WRITE_COPIES > 1) begin : g_write_copies
    always_ff @(posedge clk) begin
      for (int copy = 0; copy < WRITE_COPIES; copy++) begin
        write_address_copy[copy] <= result_address;
        write_value_copy[copy]   <= written_value;
      end
    end
  end else begin : g_write_single
    assign write_address_copy[0] = window_address[0];
    assign write_value_copy[0]   = window_value[0];
  end

  always_ff @(posedge clk) begin
    window_address[0] <= result_address;
    window_value[0]   <= written_value;
    for (int age = 1; age < WINDOW_DEPTH; age++) begin
      window_address[age] <= window_address[age-1];
      window_value[age]   <= window_value[age-1];
    end
    check_flags <= flags;
    check_symbol <= op_symbol;
    check_cause_venue <= is_live ? op_venue : '0;
    check_stamp <= is_live ? op_stamp : '0;
    check_epoch <= op_epoch;
  end

  // Number and build the beat
  logic [SEQ_W-1:0] sequence_counter;
  logic [EGRESS_W-1:0] beat;
  logic beat_valid;
  logic [EGRESS_W-1:0] beat_data;

  if (BUILD == gz_pkg::BUILD_NBBO) begin : g_nbbo_beat
    nbbo_result_t fields;
    nbbo_beat_t   nbbo_beat;

    assign fields = nbbo_result_t'(window_value[0]);

    always_comb begin
      nbbo_beat = '0;
      nbbo_beat.sequence_number = sequence_counter;
      nbbo_beat.epoch = check_epoch;
      nbbo_beat.symbol = 16'(check_symbol);
      nbbo_beat.cause_venue = check_cause_venue;
      nbbo_beat.bid_venue = fields.bid.venue;
      nbbo_beat.ask_venue = fields.ask.venue;
      nbbo_beat.flags = check_flags;
      nbbo_beat.bid_price = fields.bid.price;
      nbbo_beat.ask_price = fields.ask.price;
      nbbo_beat.bid_size = fields.bid.size;
      nbbo_beat.ask_size = fields.ask.size;
      nbbo_beat.stamp_low = check_stamp;
    end

    assign beat = EGRESS_W'(nbbo_beat);
  end else begin : g_montage_beat
    montage_result_t fields;
    montage_beat_t   montage_beat;

    assign fields = montage_result_t'(window_value[0]);

    always_comb begin
      montage_beat = '0;
      montage_beat.sequence_number = sequence_counter;
      montage_beat.epoch = check_epoch;
      montage_beat.symbol = 16'(check_symbol);
      montage_beat.cause_venue = check_cause_venue;
      montage_beat.flags = check_flags;
      montage_beat.stamp = stamp_t'(check_stamp);
      montage_beat.bid = fields.bid;
      montage_beat.ask = fields.ask;
    end

    assign beat = EGRESS_W'(montage_beat);
  end

  // Increment the sequence number in chunks
  // A plain 64-bit increment synthesizes to a ripple chain that misses the
  // clock at the slow corner, so each chunk takes its carry from the all-ones
  // flags of the chunks below it.
  localparam int SEQ_CHUNK_W = 16;
  localparam int SEQ_CHUNKS = SEQ_W / SEQ_CHUNK_W;

  logic [SEQ_CHUNKS-1:0] chunk_carry;
  logic [SEQ_W-1:0] sequence_next;

  assign chunk_carry[0] = 1'b1;

  for (genvar chunk = 1; chunk < SEQ_CHUNKS; chunk++) begin : g_chunk_carry
    assign chunk_carry[chunk] = chunk_carry[chunk-1]
        && (sequence_counter[(chunk-1)*SEQ_CHUNK_W+:SEQ_CHUNK_W] == '1);
  end

  always_comb begin
    for (int chunk = 0; chunk < SEQ_CHUNKS; chunk++) begin
      sequence_next[chunk*SEQ_CHUNK_W+:SEQ_CHUNK_W] =
          sequence_counter[chunk*SEQ_CHUNK_W+:SEQ_CHUNK_W] + SEQ_CHUNK_W'(chunk_carry[chunk]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sequence_counter <= '0;
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= check_publish;
      if (check_publish) begin
        sequence_counter <= sequence_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    beat_data <= beat;
  end

  // Queue the beats for the port
  gz_egress_fifo #(
      .WIDTH(EGRESS_W),
      .DEPTH(EGRESS_DEPTH)
  ) u_egress_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_valid),
      .in_data(beat_data),
      .out_valid(egress_tvalid),
      .out_ready(egress_tready),
      .out_data(egress_tdata)
  );

  // Return the credits
  // Init ops are issued without credit, so only live and sweep ops return one
  // when they publish nothing.
  logic [1:0] returned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returned <= '0;
    end else begin
      returned <= 2'(check_valid && !check_init && !check_publish)
          + 2'(egress_tvalid && egress_tready);
    end
  end

  assign credit.returned = returned;

  // Report each checked op, its beat and each beat leaving the port
  logic checked;
  logic published;
  logic departed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked   <= 1'b0;
      published <= 1'b0;
      departed  <= 1'b0;
    end else begin
      checked   <= check_valid && !check_init;
      published <= check_publish;
      departed  <= egress_tvalid && egress_tready;
    end
  end

  assign credit.checked = checked;
  assign credit.published = published;
  assign credit.departed = departed;
  assign credit.next_sequence = sequence_counter;

endmodule
