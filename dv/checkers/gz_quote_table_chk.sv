// Quote table checker

module gz_quote_table_chk #(
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES,
    parameter int NUM_SYMBOLS = gz_pkg::NUM_SYMBOLS,
    localparam int ADDR_W = (NUM_SYMBOLS > 1) ? $clog2(NUM_SYMBOLS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic op_valid,
    input gz_pkg::op_t op,
    input logic row_valid,
    input gz_pkg::op_t row_op,
    input gz_pkg::row_t row,
    input logic ram_read_enable,
    input logic [ADDR_W-1:0] ram_read_address,
    input logic [NUM_VENUES-1:0] ram_write_enable,
    input logic [ADDR_W-1:0] ram_write_address,
    input logic [NUM_VENUES-1:0] merge_written,
    input logic [NUM_VENUES-1:0] merge_near_hit,
    input logic [NUM_VENUES-1:0] merge_far_hit
);

  import gz_pkg::column_t;
  import gz_pkg::op_t;
  import gz_pkg::row_t;
  import gz_pkg::op_kind_e;
  import gz_pkg::venue_t;
  import gz_pkg::OP_INIT;
  import gz_pkg::OP_UPDATE;
  import gz_pkg::OP_CLEAR;

  localparam int TABLE_LATENCY = 3;

  typedef logic [NUM_VENUES-1:0] column_mask_t;

  // Columns an op writes, and their new value
  function automatic column_mask_t writes_of(op_kind_e kind, venue_t written_venue);
    column_mask_t mask = '0;
    if (kind == OP_INIT) begin
      mask = '1;
    end else if (kind == OP_UPDATE || kind == OP_CLEAR) begin
      for (int venue = 0; venue < NUM_VENUES; venue++) begin
        mask[venue] = (int'(written_venue) == venue);
      end
    end
    return mask;
  endfunction

  function automatic column_t value_of(op_kind_e kind, column_t quote);
    return (kind == OP_UPDATE) ? quote : '0;
  endfunction

  // Shadow table, applied in issue order
  // A column is known once an op has written it since reset. The RAM starts
  // with any content, so unknown columns are not compared.
  column_t shadow[NUM_SYMBOLS][NUM_VENUES];
  column_mask_t known[NUM_SYMBOLS];

  logic expect_valid[TABLE_LATENCY];
  op_t expect_op[TABLE_LATENCY];
  row_t expect_row[TABLE_LATENCY];
  column_mask_t expect_known[TABLE_LATENCY];

  row_t next_row;
  column_mask_t next_known;
  column_mask_t op_writes;
  logic op_in_range;
  logic [ADDR_W-1:0] op_row;

  assign op_writes = writes_of(op.kind, op.venue);
  assign op_in_range = int'(op.symbol) < NUM_SYMBOLS;
  assign op_row = op.symbol[ADDR_W-1:0];

  always_comb begin
    next_row   = '0;
    next_known = '0;
    if (op_in_range) begin
      next_known = known[op_row] | op_writes;
      for (int venue = 0; venue < NUM_VENUES; venue++) begin
        next_row[venue] = op_writes[venue] ? value_of(op.kind, op.quote) : shadow[op_row][venue];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int symbol = 0; symbol < NUM_SYMBOLS; symbol++) begin
        known[symbol] <= '0;
      end
      for (int stage = 0; stage < TABLE_LATENCY; stage++) begin
        expect_valid[stage] <= 1'b0;
      end
    end else begin
      if (op_valid && op_in_range) begin
        known[op_row] <= next_known;
        for (int venue = 0; venue < NUM_VENUES; venue++) begin
          shadow[op_row][venue] <= next_row[venue];
        end
      end
      expect_valid[0] <= op_valid;
      for (int stage = 1; stage < TABLE_LATENCY; stage++) begin
        expect_valid[stage] <= expect_valid[stage-1];
      end
    end
    expect_op[0] <= op;
    expect_row[0] <= next_row;
    expect_known[0] <= next_known;
    for (int stage = 1; stage < TABLE_LATENCY; stage++) begin
      expect_op[stage] <= expect_op[stage-1];
      expect_row[stage] <= expect_row[stage-1];
      expect_known[stage] <= expect_known[stage-1];
    end
  end

  // Compare the passed-on row with the shadow
  logic row_matches;

  always_comb begin
    row_matches = 1'b1;
    for (int venue = 0; venue < gz_pkg::NUM_VENUES; venue++) begin
      if (venue >= NUM_VENUES) begin
        row_matches &= (row[venue] == '0);
      end else if (expect_known[TABLE_LATENCY-1][venue]) begin
        row_matches &= (row[venue] == expect_row[TABLE_LATENCY-1][venue]);
      end
    end
  end

  a_row_timing :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid == expect_valid[TABLE_LATENCY-1])
  else $error("row_out.valid does not follow op_in.valid by %0d cycles", TABLE_LATENCY);

  a_row_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid |-> row_op == expect_op[TABLE_LATENCY-1])
  else $error("row_out.op differs from the op issued %0d cycles earlier", TABLE_LATENCY);

  a_row_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> row_matches)
  else $error("row for symbol %0d differs from the shadow table", $sampled(row_op.symbol));

  a_own_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_op.kind == OP_UPDATE |-> row[row_op.venue] == row_op.quote)
  else $error("row for symbol %0d lacks the op's own quote", $sampled(row_op.symbol));

  a_init_empty :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && row_op.kind == OP_INIT |-> row == '0)
  else $error("init row for symbol %0d is not empty", $sampled(row_op.symbol));

  a_symbol_range :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> op_in_range)
  else $error("op symbol %0d is out of range", $sampled(op.symbol));

  a_venue_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && (op.kind == OP_UPDATE || op.kind == OP_CLEAR) |-> int'(op.venue) < NUM_VENUES)
  else $error("op venue %0d is out of range", $sampled(op.venue));

  // Track the two ops issued before the current one
  logic history_valid[2];
  op_t history_op[2];
  column_mask_t history_writes[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_valid[0] <= 1'b0;
      history_valid[1] <= 1'b0;
    end else begin
      history_valid[0] <= op_valid;
      history_valid[1] <= history_valid[0];
    end
    history_op[0] <= op;
    history_op[1] <= history_op[0];
    history_writes[0] <= op_writes;
    history_writes[1] <= history_writes[0];
  end

  logic near_same;
  logic far_same;
  column_t near_value;
  column_t far_value;

  assign near_value = value_of(history_op[0].kind, history_op[0].quote);
  assign far_value  = value_of(history_op[1].kind, history_op[1].quote);

  assign near_same  = op_valid && history_valid[0] && history_op[0].symbol == op.symbol;
  assign far_same   = op_valid && history_valid[1] && history_op[1].symbol == op.symbol;

  for (genvar venue = 0; venue < NUM_VENUES; venue++) begin : g_column
    logic near_case;
    logic far_case;
    logic collision;

    // Op one cycle older on the same symbol writes this column
    assign near_case = near_same && history_writes[0][venue] && !op_writes[venue];

    // Op two cycles older writes it, and its write meets this read in the RAM
    assign far_case = far_same && history_writes[1][venue] && !op_writes[venue] &&
        !(near_same && history_writes[0][venue]);

    a_near_forward :
    assert property (@(posedge clk) disable iff (!rst_n)
        near_case |-> ##TABLE_LATENCY row[venue] == $past(
        near_value, TABLE_LATENCY
    ))
    else $error("column %0d of the op one cycle older is not forwarded", venue);

    a_far_forward :
    assert property (@(posedge clk) disable iff (!rst_n)
        far_case |-> ##TABLE_LATENCY row[venue] == $past(
        far_value, TABLE_LATENCY
    ))
    else $error("column %0d of the op two cycles older is not forwarded", venue);

    c_near_forward :
    cover property (@(posedge clk) disable iff (!rst_n) near_case);

    c_far_forward :
    cover property (@(posedge clk) disable iff (!rst_n) far_case);

    // Never merge RAM data from a read that met a write of its slice
    assign collision = ram_read_enable && ram_write_enable[venue] &&
        ram_write_address == ram_read_address;

    a_collision_unused :
    assert property (@(posedge clk) disable iff (!rst_n)
        collision |-> ##2 (merge_written[venue] || merge_near_hit[venue] || merge_far_hit[venue]))
    else $error("column %0d merged RAM data from a read that met a write", venue);
  end

endmodule

bind gz_quote_table gz_quote_table_chk #(
    .NUM_VENUES (NUM_VENUES),
    .NUM_SYMBOLS(NUM_SYMBOLS)
) u_quote_table_chk (
    .clk(clk),
    .rst_n(rst_n),
    .op_valid(op_in.valid),
    .op(op_in.op),
    .row_valid(row_out.valid),
    .row_op(row_out.op),
    .row(row_out.row),
    .ram_read_enable(ram_read_enable),
    .ram_read_address(ram_read_address),
    .ram_write_enable(ram_write_enable),
    .ram_write_address(ram_write_address),
    .merge_written(read2_written),
    .merge_near_hit(near_hit),
    .merge_far_hit(far_hit)
);
