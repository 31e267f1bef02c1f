// One-read one-write RAM wrapper

module gz_ram_1r1w #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    parameter int READ_LATENCY = 1,
    parameter int WRITE_COPIES = 1,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic write_enable,
    input logic [WRITE_COPIES-1:0][ADDR_W-1:0] write_address,
    input logic [WRITE_COPIES-1:0][WIDTH-1:0] write_data,
    input logic read_enable,
    input logic [ADDR_W-1:0] read_address,
    output logic [WIDTH-1:0] read_data
);

  // Choose flops or macros
  // Arrays of 32 words or fewer stay in flops at any width, because the
  // smallest macro used has 64 words.
  localparam int FLOP_MAX_BITS = 4096;
  localparam int MACRO_MIN_DEPTH = 33;
  localparam bit USE_MACRO = ((WIDTH * DEPTH) > FLOP_MAX_BITS) && (DEPTH >= MACRO_MIN_DEPTH);

  // Macro tiling
  localparam int MACRO_DEPTH = (DEPTH > 64) ? 128 : 64;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int BANK_SLOTS = 1 << BANK_W;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

  logic [WIDTH-1:0] first_stage;
  logic [WIDTH-1:0] read_stage  [READ_LATENCY];

  if (READ_LATENCY < 1) begin : g_latency_error
    $error("gz_ram_1r1w: READ_LATENCY must be at least 1");
  end

  if (WRITE_COPIES < 1) begin : g_copies_error
    $error("gz_ram_1r1w: WRITE_COPIES must be at least 1");
  end

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] idle_stage;

    // Write port
    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address[0]] <= write_data[0];
      end
    end

    // Read port with collision and idle corruption
    // A same-address read and write returns the inverted old word. In
    // simulation a cycle without a read also shifts the stage left with its
    // inverted top bit fed back. A real macro defines neither case, so no
    // caller may rely on them, and synthesis keeps the plain enable.
`ifdef SYNTHESIS
    assign idle_stage = first_stage;
`else
    assign idle_stage = WIDTH'({first_stage, ~first_stage[WIDTH-1]});
`endif

    always_ff @(posedge clk) begin
      if (read_enable) begin
        if (write_enable && (write_address[0] == read_address)) begin
          first_stage <= ~memory[read_address];
        end else begin
          first_stage <= memory[read_address];
        end
      end else begin
        first_stage <= idle_stage;
      end
    end
  end else begin : g_macros
    logic [WRITE_COPIES-1:0][BANK_W-1:0] write_bank;
    logic [BANK_W-1:0] read_bank;
    logic [BANK_W-1:0] read_bank_q;
    logic [WRITE_COPIES-1:0][MACRO_ADDR_W-1:0] write_row;
    logic [MACRO_ADDR_W-1:0] read_row;
    logic [WRITE_COPIES-1:0][PADDED_W-1:0] padded_write_data;
    logic [BANK_SLOTS-1:0][PADDED_W-1:0] bank_data;

    if (WRITE_COPIES > BANKS) begin : g_bank_copies_error
      $error("gz_ram_1r1w: WRITE_COPIES %0d exceeds the %0d banks", WRITE_COPIES, BANKS);
    end

    // Split addresses into bank and row
    for (genvar copy = 0; copy < WRITE_COPIES; copy++) begin : g_write_copy
      if (BANKS > 1) begin : g_banked
        assign write_bank[copy] = write_address[copy][ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_single
        assign write_bank[copy] = '0;
      end
      assign write_row[copy] = write_address[copy][MACRO_ADDR_W-1:0];

      // Pad the last column with zeros
      always_comb begin
        padded_write_data[copy] = '0;
        padded_write_data[copy][WIDTH-1:0] = write_data[copy];
      end
    end

    if (BANKS > 1) begin : g_read_banked
      assign read_bank = read_address[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_read_single
      assign read_bank = '0;
    end
    assign read_row = read_address[MACRO_ADDR_W-1:0];

    // Remember the bank being read
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_bank_q <= read_bank;
      end
    end

    // Place the macro array
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      localparam logic [BANK_W-1:0] BANK_INDEX = BANK_W'(bank);
      localparam int COPY = bank * WRITE_COPIES / BANKS;
      logic bank_write;
      logic bank_read;

      assign bank_write = write_enable && (write_bank[COPY] == BANK_INDEX);
      assign bank_read  = read_enable && (read_bank == BANK_INDEX);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 128) begin : g_deep
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .ren_in(bank_read),
              .raddr_in(read_row),
              .rdata_out(bank_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(bank_write),
              .waddr_in(write_row[COPY]),
              .wdata_in(padded_write_data[COPY][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_shallow
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .ren_in(bank_read),
              .raddr_in(read_row),
              .rdata_out(bank_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(bank_write),
              .waddr_in(write_row[COPY]),
              .wdata_in(padded_write_data[COPY][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    // Fill the select tree up to a power of two
    for (genvar bank = BANKS; bank < BANK_SLOTS; bank++) begin : g_unused_bank
      assign bank_data[bank] = '0;
    end

    // Select the bank that was read
    assign first_stage = bank_data[read_bank_q][WIDTH-1:0];
  end

  // Output pipeline
  assign read_stage[0] = first_stage;

  for (genvar stage = 1; stage < READ_LATENCY; stage++) begin : g_pipe
    always_ff @(posedge clk) begin
      read_stage[stage] <= read_stage[stage-1];
    end
  end

  assign read_data = read_stage[READ_LATENCY-1];

endmodule
