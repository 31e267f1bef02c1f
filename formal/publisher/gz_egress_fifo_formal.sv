// Egress FIFO proof harness

module gz_egress_fifo_formal #(
    parameter int DEPTH = 8,
    parameter int WIDTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic offer,
    input logic mark,
    input logic out_ready
);

  localparam int COUNT_W = $clog2(DEPTH + 2);
  localparam logic [WIDTH-1:0] FIRST = WIDTH'(1);
  localparam logic [WIDTH-1:0] SECOND = WIDTH'(2);

  logic in_valid;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic handshake;

  assign handshake = out_valid && out_ready;

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Offer beats within the publisher's credit of DEPTH + 1
  logic [COUNT_W-1:0] held;

  assign in_valid = offer && (held < COUNT_W'(DEPTH + 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + COUNT_W'(in_valid) - COUNT_W'(handshake);
    end
  end

  // Tag two beats
  // The first marked beat carries FIRST, the second SECOND and every other
  // beat zero. The FIFO never looks at its data, so a fault that reorders,
  // loses or repeats any beats does so to some such pair.
  logic first_in;
  logic second_in;
  logic first_out;
  logic second_out;
  logic [COUNT_W-1:0] first_ahead;
  logic [COUNT_W-1:0] second_ahead;
  logic tag_first;
  logic tag_second;

  assign tag_first = in_valid && mark && !first_in;
  assign tag_second = in_valid && mark && first_in && !second_in;
  assign in_data = tag_first ? FIRST : (tag_second ? SECOND : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_in <= 1'b0;
      second_in <= 1'b0;
      first_out <= 1'b0;
      second_out <= 1'b0;
      first_ahead <= '0;
      second_ahead <= '0;
    end else begin
      if (tag_first) begin
        first_in <= 1'b1;
        first_ahead <= held - COUNT_W'(handshake);
      end else if (handshake && (first_ahead != '0)) begin
        first_ahead <= first_ahead - 1'b1;
      end
      if (tag_second) begin
        second_in <= 1'b1;
        second_ahead <= held - COUNT_W'(handshake);
      end else if (handshake && (second_ahead != '0)) begin
        second_ahead <= second_ahead - 1'b1;
      end
      if (handshake && first_in && (first_ahead == '0)) first_out <= 1'b1;
      if (handshake && second_in && (second_ahead == '0)) second_out <= 1'b1;
    end
  end

  gz_egress_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data)
  );

  // Lay out the stored beats in departure order
  // A FIFO holds at most DEPTH beats in its RAM, 4 in its head buffer and 2
  // in its read pipe.
  localparam int PLACES = DEPTH + 6;

  logic [DEPTH-1:0][WIDTH-1:0] ram_words;
  logic [PLACES-1:0][WIDTH-1:0] stream;
  logic [$clog2(PLACES+1)-1:0] stored;

  always_comb begin
    for (int word = 0; word < DEPTH; word++) begin
      ram_words[word] = dut.u_ram.g_flops.memory[word];
    end
  end

  gz_egress_fifo_layout #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_layout (
      .head_data(dut.head_data),
      .head_count(dut.head_count),
      .read_slot(dut.read_slot),
      .read_pending(dut.read_pending),
      .first_stage(dut.u_ram.first_stage),
      .read_data(dut.u_ram.read_data),
      .ram_words(ram_words),
      .read_pointer(dut.read_pointer),
      .ram_count(dut.ram_count),
      .stream(stream),
      .stored(stored)
  );

  // Hold the tagged beats at their places
  always_comb begin
    if (rst_n) begin
      assert (held == COUNT_W'(stored));
      assert (!second_in || first_in);
      assert (!second_out || first_out);
      assert (!first_out || first_in);
      assert (!second_out || second_in);
      if (first_in && !first_out) assert (first_ahead < held);
      if (second_in && !second_out) assert (second_ahead < held);
      for (int place = 0; place < PLACES; place++) begin
        if (place < int'(held)) begin
          if (first_in && !first_out && (place == int'(first_ahead))) begin
            assert (stream[place] == FIRST);
          end else if (second_in && !second_out && (place == int'(second_ahead))) begin
            assert (stream[place] == SECOND);
          end else begin
            assert (stream[place] == '0);
          end
        end
      end
      if (second_in && !first_out) begin
        assert (second_ahead > first_ahead);
      end
    end
  end

  // Each tagged beat leaves once, at its place in the stream
  logic first_due;
  logic second_due;

  assign first_due = first_in && !first_out && (first_ahead == '0);
  assign second_due = second_in && !second_out && (second_ahead == '0);

  always_comb begin
    if (rst_n && handshake) begin
      assert ((out_data == FIRST) == first_due);
      assert ((out_data == SECOND) == second_due);
    end
    if (rst_n) begin
      assert (held <= COUNT_W'(DEPTH + 1));
    end
  end

  // Reach both tagged beats leaving after a pass through the RAM
  logic first_stored;
  logic second_stored;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_stored  <= 1'b0;
      second_stored <= 1'b0;
    end else begin
      if (tag_first) first_stored <= dut.ram_write;
      if (tag_second) second_stored <= dut.ram_write;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (handshake && second_due && first_stored && second_stored);
      cover (handshake && second_due && !first_stored && second_stored);
    end
  end

endmodule
