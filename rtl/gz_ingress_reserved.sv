// Reserved queue of one venue

module gz_ingress_reserved #(
    parameter int RESERVED_DEPTH = gz_pkg::RESERVED_DEPTH,
    localparam int SLOT_W = (RESERVED_DEPTH > 1) ? $clog2(RESERVED_DEPTH) : 1,
    localparam int POINTER_W = SLOT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Direct write from validation
    input logic write_valid,
    input gz_pkg::entry_t write_entry,

    // Refill from the pool
    input logic refill_reserve,
    input logic land_valid,
    input gz_pkg::entry_t land_entry,
    output logic room,

    // Release and pop
    input logic release_take,
    output logic unreleased,
    output gz_pkg::stamp_t release_stamp,
    input logic pop,
    output gz_pkg::entry_t head_entry
);
  import gz_pkg::entry_t;

  entry_t slot[RESERVED_DEPTH];
  logic [POINTER_W-1:0] alloc_pointer;
  logic [POINTER_W-1:0] landed_pointer;
  logic [POINTER_W-1:0] release_pointer;
  logic [POINTER_W-1:0] pop_pointer;
  logic [POINTER_W-1:0] used;
  logic store;

  // Check the depth is a power of two
  if ((RESERVED_DEPTH & (RESERVED_DEPTH - 1)) != 0) begin : g_depth_check
    $error("RESERVED_DEPTH must be a power of two");
  end

  assign used  = alloc_pointer - pop_pointer;
  assign room  = (used < POINTER_W'(RESERVED_DEPTH));
  assign store = write_valid || land_valid;

  // Advance the pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_pointer <= '0;
      landed_pointer <= '0;
      release_pointer <= '0;
      pop_pointer <= '0;
    end else begin
      alloc_pointer <= alloc_pointer + POINTER_W'(write_valid || refill_reserve);
      landed_pointer <= landed_pointer + POINTER_W'(store);
      release_pointer <= release_pointer + POINTER_W'(release_take);
      pop_pointer <= pop_pointer + POINTER_W'(pop);
    end
  end

  // Land entries in arrival order
  // A direct write only happens with no refill in flight, so both kinds of
  // store go to the landed pointer.
  always_ff @(posedge clk) begin
    if (store) begin
      slot[landed_pointer[SLOT_W-1:0]] <= write_valid ? write_entry : land_entry;
    end
  end

  // Read the release candidate and the head
  assign unreleased = (landed_pointer != release_pointer);
  assign release_stamp = slot[release_pointer[SLOT_W-1:0]].stamp;
  assign head_entry = slot[pop_pointer[SLOT_W-1:0]];

endmodule
