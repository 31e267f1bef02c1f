// RAM wrapper check for one shape

module ram_case #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    parameter int READ_LATENCY = 1,
    parameter int WRITE_COPIES = 1,
    parameter int OPS = 20000,
    parameter int SEED = 1,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic write_enable;
  logic [ADDR_W-1:0] write_address;
  logic [WIDTH-1:0] write_data;
  logic read_enable;
  logic [ADDR_W-1:0] read_address;
  logic [WIDTH-1:0] read_data;

  logic [WIDTH-1:0] expected_memory[DEPTH];
  logic [WIDTH-1:0] expected_stage[READ_LATENCY];
  logic [READ_LATENCY-1:0] expected_valid;
  logic [WIDTH-1:0] last_returned;
  logic returned_any;

  int cycle;
  int checks;
  int idle_checks;
  int collisions;
  int seed_state;

  logic [WRITE_COPIES-1:0][ADDR_W-1:0] write_address_copy;
  logic [WRITE_COPIES-1:0][WIDTH-1:0] write_data_copy;

  // Drive every write copy alike
  always_comb begin
    for (int copy = 0; copy < WRITE_COPIES; copy++) begin
      write_address_copy[copy] = write_address;
      write_data_copy[copy] = write_data;
    end
  end

  gz_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .READ_LATENCY(READ_LATENCY),
      .WRITE_COPIES(WRITE_COPIES)
  ) u_dut (
      .clk(clk),
      .write_enable(write_enable),
      .write_address(write_address_copy),
      .write_data(write_data_copy),
      .read_enable(read_enable),
      .read_address(read_address),
      .read_data(read_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    int unsigned pick;
    pick = $urandom_range(0, 9);
    // Stay near bank edges and a few hot words to force collisions
    if (pick < 3) return ADDR_W'($urandom_range(0, 3));
    if (pick < 5 && DEPTH > 128) return ADDR_W'(128 * $urandom_range(0, DEPTH / 128 - 1) + 127);
    return ADDR_W'($urandom_range(0, DEPTH - 1));
  endfunction

  // Drive stimulus
  initial begin
    done = 1'b0;
    seed_state = $urandom(SEED);
    write_enable = 1'b0;
    read_enable = 1'b0;
    write_address = '0;
    read_address = '0;
    write_data = '0;
    cycle = 0;

    // Fill every word before any read
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      write_enable = 1'b1;
      write_address = ADDR_W'(address);
      write_data = random_word();
    end

    // Mix reads, writes, collisions and idle cycles
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      write_enable = ($urandom_range(0, 99) < 60);
      read_enable = ($urandom_range(0, 99) < 70);
      write_address = random_address();
      read_address = ($urandom_range(0, 9) == 0) ? write_address : random_address();
      write_data = random_word();
    end

    @(negedge clk);
    write_enable = 1'b0;
    read_enable  = 1'b0;
    repeat (READ_LATENCY + 2) @(negedge clk);
    done = 1'b1;
  end

  // Track the expected contents
  always @(posedge clk) begin
    expected_valid[0] <= read_enable;
    if (read_enable) begin
      if (write_enable && (write_address == read_address)) begin
        expected_stage[0] <= ~expected_memory[read_address];
        collisions <= collisions + 1;
      end else begin
        expected_stage[0] <= expected_memory[read_address];
      end
    end
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      expected_stage[stage] <= expected_stage[stage-1];
      expected_valid[stage] <= expected_valid[stage-1];
    end
    if (write_enable) begin
      expected_memory[write_address] <= write_data;
    end
  end

  initial begin
    expected_valid = '0;
    returned_any = 1'b0;
    errors = 0;
    checks = 0;
    idle_checks = 0;
    collisions = 0;
  end

  // Compare each read as it returns
  always @(negedge clk) begin
    if (expected_valid[READ_LATENCY-1]) begin
      checks++;
      last_returned = read_data;
      returned_any  = 1'b1;
      if (read_data !== expected_stage[READ_LATENCY-1]) begin
        errors++;
        if (errors <= 5) begin
          $display("ram %0dx%0d latency %0d: read %h, expected %h at %0t", DEPTH, WIDTH,
                   READ_LATENCY, read_data, expected_stage[READ_LATENCY-1], $time);
        end
      end
    end
  end

  // Check that an idle cycle does not repeat the last word
  // The wrapper defines read_data only in the cycle a read returns. The models
  // corrupt every other cycle, so a caller that keeps using a word fails. The
  // corruption repeats after twice the word or column width in cycles, so the
  // check stops with the stimulus.
  always @(negedge clk) begin
    if (!expected_valid[READ_LATENCY-1] && returned_any && !done) begin
      idle_checks++;
      if (read_data === last_returned) begin
        errors++;
        if (errors <= 5) begin
          $display("ram %0dx%0d latency %0d: idle cycle repeats %h at %0t", DEPTH, WIDTH,
                   READ_LATENCY, read_data, $time);
        end
      end
    end
  end

  final begin
    $display("ram %0dx%0d latency %0d: %0d checks, %0d idle checks, %0d collisions, %0d errors",
             DEPTH, WIDTH, READ_LATENCY, checks, idle_checks, collisions, errors);
  end

endmodule
