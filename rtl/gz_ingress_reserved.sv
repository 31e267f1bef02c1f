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
    output logic room_for_two,
    output logic refill_room,

    // Release and pop
    input logic release_take,
    output logic unreleased,
    output logic [gz_pkg::RELEASE_COUNT_W-1:0] release_count,
    output gz_pkg::stamp_t release_stamp,
    output logic release_refilled,
    input logic pop,
    output gz_pkg::entry_t head_entry
);
  import gz_pkg::entry_t;

  entry_t slot[RESERVED_DEPTH];
  logic [RESERVED_DEPTH-1:0] slot_refilled;
  logic candidate_refilled;
  logic [POINTER_W-1:0] alloc_pointer;
  logic [POINTER_W-1:0] landed_pointer;
  logic [POINTER_W-1:0] release_pointer;
  logic [POINTER_W-1:0] pop_pointer;
  logic [POINTER_W-1:0] alloc_next;
  logic [POINTER_W-1:0] pop_next;
  logic [POINTER_W-1:0] used_next;
  logic [POINTER_W-1:0] release_after;
  logic store;
  logic store_candidate;
  logic write_candidate;
  gz_pkg::stamp_t landed_stamp;

  // Check the depth is a power of two that the release count can hold
  if ((RESERVED_DEPTH & (RESERVED_DEPTH - 1)) != 0) begin : g_depth_check
    $error("RESERVED_DEPTH must be a power of two");
  end
  if (RESERVED_DEPTH > gz_pkg::RESERVED_DEPTH) begin : g_count_check
    $error("RESERVED_DEPTH must not exceed the package's RESERVED_DEPTH");
  end

  assign store = write_valid || land_valid;
  assign alloc_next = alloc_pointer + POINTER_W'(write_valid || refill_reserve);
  assign pop_next = pop_pointer + POINTER_W'(pop);
  assign used_next = alloc_next - pop_next;

  // Look ahead for the refill grant
  // A direct write never meets a venue with pool entries, so it is left out
  // of the next cycle's refill room. Both room flags are registered, which
  // keeps the pointer arithmetic off the path into the refill arbiter. The
  // room that a pop frees in this cycle is added by the pool, because the pop
  // arrives too late to pass through here.
  assign refill_room = refill_reserve ? room_for_two : room;

  // Advance the pointers
  // The room flags are registered from the next pointers, so they always equal
  // used < RESERVED_DEPTH and used + 1 < RESERVED_DEPTH.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_pointer <= '0;
      landed_pointer <= '0;
      release_pointer <= '0;
      pop_pointer <= '0;
      room <= 1'b1;
      room_for_two <= RESERVED_DEPTH > 1;
    end else begin
      alloc_pointer <= alloc_next;
      landed_pointer <= landed_pointer + POINTER_W'(store);
      release_pointer <= release_pointer + POINTER_W'(release_take);
      pop_pointer <= pop_next;
      room <= (used_next < POINTER_W'(RESERVED_DEPTH));
      room_for_two <= (used_next < POINTER_W'(RESERVED_DEPTH - 1));
    end
  end

  // Count the releasable entries for the sequencer's credit cap and floors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_count <= '0;
    end else begin
      release_count <= release_count + gz_pkg::RELEASE_COUNT_W'(store) -
          gz_pkg::RELEASE_COUNT_W'(release_take);
    end
  end

  // Land entries in arrival order
  // A direct write only happens with no refill in flight, so both kinds of
  // store go to the landed pointer. The landing flag picks the data, because
  // it comes from flops and the direct write is decided late.
  always_ff @(posedge clk) begin
    if (store) begin
      slot[landed_pointer[SLOT_W-1:0]] <= land_valid ? land_entry : write_entry;
    end
  end

  // Mark entries that came through the pool
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_refilled <= '0;
    end else if (store) begin
      slot_refilled[landed_pointer[SLOT_W-1:0]] <= land_valid;
    end
  end

  // Keep the release candidate's stamp in a register
  // The stamp feeds the sequencer's key compare, so it is loaded from the slot
  // the release pointer moves to, or from the entry stored in the same cycle.
  // The direct write is decided late, so it picks last.
  assign release_after   = release_pointer + 1'b1;
  assign store_candidate = release_take ? (landed_pointer == release_after) : !unreleased;
  assign write_candidate = write_valid && store_candidate;

  always_comb begin
    if (land_valid && store_candidate) begin
      landed_stamp = land_entry.stamp;
    end else if (release_take) begin
      landed_stamp = slot[release_after[SLOT_W-1:0]].stamp;
    end else begin
      landed_stamp = release_stamp;
    end
  end

  always_ff @(posedge clk) begin
    release_stamp <= write_candidate ? write_entry.stamp : landed_stamp;
  end

  // Keep the candidate's pool flag beside its stamp
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_refilled <= 1'b0;
    end else if (write_candidate) begin
      candidate_refilled <= 1'b0;
    end else if (land_valid && store_candidate) begin
      candidate_refilled <= 1'b1;
    end else if (release_take) begin
      candidate_refilled <= slot_refilled[release_after[SLOT_W-1:0]];
    end
  end

  // Read the head and the candidate
  // The candidate flag comes from the release count, which always equals
  // landed_pointer - release_pointer, so the release pointer only drives the
  // slot select. The pool flag is masked with no candidate, because it was
  // loaded from a slot that may hold an entry already released.
  assign unreleased = (release_count != '0);
  assign release_refilled = unreleased && candidate_refilled;
  assign head_entry = slot[pop_pointer[SLOT_W-1:0]];

endmodule
