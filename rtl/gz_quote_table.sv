// Quote table

module gz_quote_table #(
    parameter int NUM_VENUES = gz_pkg::NUM_VENUES,
    parameter int NUM_SYMBOLS = gz_pkg::NUM_SYMBOLS,
    localparam int ADDR_W = (NUM_SYMBOLS > 1) ? $clog2(NUM_SYMBOLS) : 1
) (
    input logic clk,
    input logic rst_n,
    gz_op_if.sink op_in,
    gz_row_if.source row_out
);

  import gz_pkg::COLUMN_W;
  import gz_pkg::column_t;
  import gz_pkg::op_t;
  import gz_pkg::row_t;
  import gz_pkg::venue_t;
  import gz_pkg::op_kind_e;
  import gz_pkg::OP_INIT;
  import gz_pkg::OP_UPDATE;
  import gz_pkg::OP_CLEAR;

  typedef logic [NUM_VENUES-1:0] column_mask_t;

  // Lock entry of an op past its merge
  typedef struct packed {
    column_mask_t written;
    column_t value;
  } lock_entry_t;

  // Columns an op writes
  function automatic column_mask_t written_columns(op_kind_e kind, venue_t written_venue);
    column_mask_t mask;
    for (int venue = 0; venue < NUM_VENUES; venue++) begin
      unique case (kind)
        OP_INIT: mask[venue] = 1'b1;
        OP_UPDATE, OP_CLEAR: mask[venue] = (written_venue == venue_t'(venue));
        gz_pkg::OP_SWEEP: mask[venue] = 1'b0;
      endcase
    end
    return mask;
  endfunction

  // Read pipeline
  logic read1_valid;
  op_t read1_op;
  column_mask_t read1_written;
  logic read1_near_match;
  logic read1_far_match;

  logic read2_valid;
  op_t read2_op;
  column_mask_t read2_written;
  logic read2_near_match;
  logic read2_far_match;

  // Lock entries of the two ops merged before read2
  lock_entry_t lock_near;
  lock_entry_t lock_far;

  // RAM ports
  logic ram_read_enable;
  logic [ADDR_W-1:0] ram_read_address;
  column_mask_t ram_write_enable;
  logic [ADDR_W-1:0] ram_write_address;
  column_t ram_write_data;
  column_t [NUM_VENUES-1:0] ram_read_data;

  // Merge
  column_t merge_value;
  column_mask_t near_hit;
  column_mask_t far_hit;
  row_t merged_row;

  logic near_match;
  logic far_match;

  // Compare symbols at issue
  // The ops one and two cycles older are the only ones whose writes can miss
  // this read. Their matches are found here so that the merge is a plain mux.
  assign near_match = read1_valid && (op_in.op.symbol[ADDR_W-1:0] == read1_op.symbol[ADDR_W-1:0]);
  assign far_match = read2_valid && (op_in.op.symbol[ADDR_W-1:0] == read2_op.symbol[ADDR_W-1:0]);

  // Issue the row read
  assign ram_read_enable = op_in.valid;
  assign ram_read_address = op_in.op.symbol[ADDR_W-1:0];

  // Advance the read pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read1_valid <= 1'b0;
      read2_valid <= 1'b0;
    end else begin
      read1_valid <= op_in.valid;
      read2_valid <= read1_valid;
    end
  end

  always_ff @(posedge clk) begin
    read1_op <= op_in.op;
    read1_written <= written_columns(op_in.op.kind, op_in.op.venue);
    read1_near_match <= near_match;
    read1_far_match <= far_match;

    read2_op <= read1_op;
    read2_written <= read1_written;
    read2_near_match <= read1_near_match;
    read2_far_match <= read1_far_match;
  end

  // Form the merging op's own value
  assign merge_value = (read2_op.kind == OP_UPDATE) ? read2_op.quote : '0;

  // Forward each column from the youngest older writer
  // A write issued in the cycle of this read returned corrupt RAM data for its
  // slice. The far lock entry covers exactly that op, so it must stay until
  // this merge even though its write is already in the RAM.
  assign near_hit = {NUM_VENUES{read2_near_match}} & lock_near.written;
  assign far_hit = {NUM_VENUES{read2_far_match}} & lock_far.written;

  always_comb begin
    merged_row = '0;
    for (int venue = 0; venue < NUM_VENUES; venue++) begin
      if (read2_written[venue]) begin
        merged_row[venue] = merge_value;
      end else if (near_hit[venue]) begin
        merged_row[venue] = lock_near.value;
      end else if (far_hit[venue]) begin
        merged_row[venue] = lock_far.value;
      end else begin
        merged_row[venue] = ram_read_data[venue];
      end
    end
  end

  // Issue the write from the merge stage
  assign ram_write_enable = {NUM_VENUES{read2_valid}} & read2_written;
  assign ram_write_address = read2_op.symbol[ADDR_W-1:0];
  assign ram_write_data = merge_value;

  // Keep lock entries past the write
  always_ff @(posedge clk) begin
    lock_near.written <= read2_written;
    lock_near.value <= merge_value;
    lock_far <= lock_near;
  end

  // Register the merged row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_out.valid <= 1'b0;
    end else begin
      row_out.valid <= read2_valid;
    end
  end

  always_ff @(posedge clk) begin
    row_out.op  <= read2_op;
    row_out.row <= merged_row;
  end

  // Column slices
  for (genvar venue = 0; venue < NUM_VENUES; venue++) begin : g_slice
    gz_ram_1r1w #(
        .WIDTH(COLUMN_W),
        .DEPTH(NUM_SYMBOLS),
        .READ_LATENCY(2)
    ) u_ram (
        .clk(clk),
        .write_enable(ram_write_enable[venue]),
        .write_address(ram_write_address),
        .write_data(ram_write_data),
        .read_enable(ram_read_enable),
        .read_address(ram_read_address),
        .read_data(ram_read_data[venue])
    );
  end

endmodule
