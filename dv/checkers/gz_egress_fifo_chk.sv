// Egress FIFO checker

module gz_egress_fifo_chk #(
    parameter int WIDTH = gz_pkg::NBBO_BEAT_W,
    parameter int DEPTH = gz_pkg::EGRESS_DEPTH,
    parameter int HEAD_DEPTH = 4,
    parameter int READ_LATENCY = 2,
    parameter int ADDR_W = 6,
    parameter int COUNT_W = 7,
    parameter int HEAD_COUNT_W = 2,
    parameter int SLOT_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic ram_write,
    input logic read_issue,
    input logic [ADDR_W-1:0] write_pointer,
    input logic [ADDR_W-1:0] read_pointer,
    input logic [COUNT_W-1:0] ram_count,
    input logic [READ_LATENCY-1:0] read_pending,
    input logic [HEAD_COUNT_W-1:0] head_count,
    input logic [SLOT_W-1:0] read_slot,
    input logic [SLOT_W-1:0] write_slot,
    input logic pop,
    input logic append,
    input logic bypass,
    input logic landing
);

  localparam int TOTAL_W = $clog2(DEPTH + HEAD_DEPTH + READ_LATENCY + 1);

  // Record the previous port state
  logic held;
  logic [WIDTH-1:0] held_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else begin
      held <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_data <= out_data;
  end

  // Count stored beats
  logic [TOTAL_W-1:0] stored;

  always_comb begin
    stored = TOTAL_W'(head_count);
    stored = stored + TOTAL_W'(ram_count);
    for (int stage = 0; stage < READ_LATENCY; stage++) begin
      stored = stored + TOTAL_W'(read_pending[stage]);
    end
  end

  // Count beats in and out
  logic [TOTAL_W-1:0] entered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entered <= '0;
    end else begin
      entered <= entered + TOTAL_W'(in_valid) - TOTAL_W'(pop);
    end
  end

  // Count reads in flight
  logic [SLOT_W+1:0] pending_count;

  always_comb begin
    pending_count = '0;
    for (int stage = 0; stage < READ_LATENCY; stage++) begin
      pending_count = pending_count + (SLOT_W + 2)'(read_pending[stage]);
    end
  end

  // RAM slots between the read and write pointers
  logic [ADDR_W:0] ram_distance;

  assign ram_distance = (ADDR_W + 1)'(read_pointer) + (ADDR_W + 1)'(ram_count);

  // Ring slots between the read and write slots
  localparam logic [SLOT_W:0] RING_SIZE = HEAD_DEPTH;
  logic [SLOT_W:0] ring_distance;

  assign ring_distance = (write_slot >= read_slot) ?
      (SLOT_W + 1)'(write_slot) - (SLOT_W + 1)'(read_slot) :
      (SLOT_W + 1)'(write_slot) + RING_SIZE - (SLOT_W + 1)'(read_slot);

  // Shadow the stored beats in arrival order
  // Proofs leave the queue out and track two tagged beats instead.
`ifndef FORMAL
  localparam int SHADOW_DEPTH = DEPTH + HEAD_DEPTH + READ_LATENCY;
  localparam int SHADOW_W = $clog2(SHADOW_DEPTH);

  logic [WIDTH-1:0] shadow[SHADOW_DEPTH];
  logic [SHADOW_W-1:0] shadow_write;
  logic [SHADOW_W-1:0] shadow_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_write <= '0;
      shadow_read  <= '0;
    end else begin
      if (in_valid) begin
        shadow_write <= (shadow_write == SHADOW_W'(SHADOW_DEPTH - 1)) ? '0 : shadow_write + 1'b1;
      end
      if (pop) begin
        shadow_read <= (shadow_read == SHADOW_W'(SHADOW_DEPTH - 1)) ? '0 : shadow_read + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      shadow[shadow_write] <= in_data;
    end
  end

  beats_leave_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !pop || (out_data == shadow[shadow_read]));
`endif

  no_ram_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_write && (ram_count == COUNT_W'(DEPTH))));

  no_ram_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_issue && (ram_count == '0)));

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count <= COUNT_W'(DEPTH));

  no_head_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(append && !pop && (head_count == HEAD_COUNT_W'(HEAD_DEPTH))));

  head_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) head_count <= HEAD_COUNT_W'(HEAD_DEPTH));

  ring_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_distance == ((head_count == HEAD_COUNT_W'(HEAD_DEPTH)) ?
      '0 : (SLOT_W + 1)'(head_count)));

  pointers_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_pointer == ADDR_W'((ram_distance >= (ADDR_W + 1)'(DEPTH)) ?
      ram_distance - (ADDR_W + 1)'(DEPTH) : ram_distance));

  head_holds_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      (SLOT_W + 2)'(head_count) + pending_count <= (SLOT_W + 2)'(HEAD_DEPTH));

  no_idle_backlog :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((ram_count != '0) && (head_count == '0) && (read_pending == '0) && !read_issue));

  no_same_word_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_write && read_issue && (write_pointer == read_pointer)));

  bypass_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(bypass && landing));

  every_beat_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_write || bypass) == in_valid);

  every_beat_stored_once :
  assert property (@(posedge clk) disable iff (!rst_n) stored == entered);

  output_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !held || (out_valid && (out_data == held_data)));

  quiet_in_reset :
  assert property (@(posedge clk) rst_n || !out_valid);

  // Cover the fullest RAM, a pointer wrap and a bypass under backpressure
  // With DEPTH + 1 credits and a full head buffer the RAM holds at most
  // DEPTH + 1 - HEAD_DEPTH beats, so that is the fullest reachable state.
  ram_fullest_seen :
  cover property (@(posedge clk) disable iff (!rst_n)
      ram_count == COUNT_W'(DEPTH + 1 - HEAD_DEPTH));

  pointer_wrap_seen :
  cover property (@(posedge clk) disable iff (!rst_n)
      ram_write && (write_pointer == ADDR_W'(DEPTH - 1)));

  bypass_seen :
  cover property (@(posedge clk) disable iff (!rst_n) bypass && out_valid && !out_ready);

endmodule

bind gz_egress_fifo gz_egress_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .HEAD_DEPTH(HEAD_DEPTH),
    .READ_LATENCY(READ_LATENCY),
    .ADDR_W(ADDR_W),
    .COUNT_W(COUNT_W),
    .HEAD_COUNT_W(HEAD_COUNT_W),
    .SLOT_W(SLOT_W)
) u_gz_egress_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .ram_write(ram_write),
    .read_issue(read_issue),
    .write_pointer(write_pointer),
    .read_pointer(read_pointer),
    .ram_count(ram_count),
    .read_pending(read_pending),
    .head_count(head_count),
    .read_slot(read_slot),
    .write_slot(write_slot),
    .pop(pop),
    .append(append),
    .bypass(bypass),
    .landing(landing)
);
