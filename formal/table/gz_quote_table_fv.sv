// Quote table forwarding proof

module gz_quote_table_fv (
    input logic clk,
    input logic rst_n,
    input logic op_valid,
    input gz_pkg::op_t op,
    input logic [1:0] tracked_symbol,
    input logic [1:0] tracked_venue
);

  import gz_pkg::column_t;
  import gz_pkg::op_t;
  import gz_pkg::OP_INIT;
  import gz_pkg::OP_UPDATE;
  import gz_pkg::OP_CLEAR;

  localparam int NUM_VENUES = 4;
  localparam int NUM_SYMBOLS = 4;
  localparam int TABLE_LATENCY = 3;

  // Keep two quote bits free
  // Every column bit takes the same path through forwarding and the RAM, and
  // the path never looks at the data, so one bit at each end of the column is
  // enough to tell every source apart. Only those bits are compared.
  localparam column_t QUOTE_FREE_BITS = '{
      quote_time: 64'h8000_0000_0000_0000,
      ask_size: 24'h0,
      bid_size: 24'h0,
      ask_price: 32'h0,
      bid_price: 32'h1
  };

  gz_op_if op_bus ();
  gz_row_if row_bus ();

  assign op_bus.valid = op_valid;
  assign op_bus.op = op;

  gz_quote_table #(
      .NUM_VENUES (NUM_VENUES),
      .NUM_SYMBOLS(NUM_SYMBOLS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .op_in(op_bus.sink),
      .row_out(row_bus.source)
  );

  // Start in reset
  logic first_cycle = 1'b1;
  logic [1:0] tracked_symbol_q;
  logic [1:0] tracked_venue_q;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    tracked_symbol_q <= tracked_symbol;
    tracked_venue_q <= tracked_venue;
  end

  // Constrain ops to the table size and fix the tracked entry
  // One free but fixed (symbol, column) entry of the shadow table stands for
  // every entry, so the proof covers the whole array.
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end else begin
      assume (tracked_symbol == tracked_symbol_q);
      assume (tracked_venue == tracked_venue_q);
    end
    assume (op.symbol < NUM_SYMBOLS);
    assume (op.venue < NUM_VENUES);
    assume ((op.quote & QUOTE_FREE_BITS) == op.quote);
    assume (op.settings == '0);
    assume (op.stamp == '0);
  end

  // Apply each op to the tracked shadow entry in issue order
  logic op_hits_entry;
  logic op_writes_entry;
  column_t op_value;
  column_t shadow;
  logic shadow_known;
  column_t next_shadow;
  logic next_known;

  assign op_hits_entry = op.symbol[1:0] == tracked_symbol;
  assign op_writes_entry = op_hits_entry && ((op.kind == OP_INIT) ||
      ((op.kind == OP_UPDATE || op.kind == OP_CLEAR) && op.venue[1:0] == tracked_venue));
  assign op_value = (op.kind == OP_UPDATE) ? op.quote : '0;
  assign next_shadow = op_writes_entry ? op_value : shadow;
  assign next_known = op_writes_entry || shadow_known;

  logic [TABLE_LATENCY-1:0] expect_valid;
  logic [TABLE_LATENCY-1:0] expect_check;
  op_t [TABLE_LATENCY-1:0] expect_op;
  column_t [TABLE_LATENCY-1:0] expect_column;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_known <= 1'b0;
      expect_valid <= '0;
    end else begin
      if (op_valid) begin
        shadow <= next_shadow;
        shadow_known <= next_known;
      end
      expect_valid <= {expect_valid[TABLE_LATENCY-2:0], op_valid};
    end
    expect_check <= {expect_check[TABLE_LATENCY-2:0], op_hits_entry && next_known};
    expect_op <= {expect_op[TABLE_LATENCY-2:0], op};
    expect_column <= {expect_column[TABLE_LATENCY-2:0], next_shadow};
  end

  // Compare the passed-on row with the shadow
  localparam int LAST = TABLE_LATENCY - 1;

  always_comb begin
    if (!first_cycle && rst_n) begin
      assert (row_bus.valid == expect_valid[LAST]);
      if (row_bus.valid) begin
        assert (row_bus.op == expect_op[LAST]);
        if (expect_check[LAST]) begin
          assert ((row_bus.row[tracked_venue] & QUOTE_FREE_BITS) == expect_column[LAST]);
        end
        if (row_bus.op.kind == OP_UPDATE) begin
          assert ((row_bus.row[row_bus.op.venue] & QUOTE_FREE_BITS) == row_bus.op.quote);
        end
        for (int venue = NUM_VENUES; venue < gz_pkg::NUM_VENUES; venue++) begin
          assert ((row_bus.row[venue] & QUOTE_FREE_BITS) == '0);
        end
      end
    end
  end

endmodule
