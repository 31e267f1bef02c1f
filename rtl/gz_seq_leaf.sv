// Sequencer venue leaf

module gz_seq_leaf
  import gz_pkg::*;
#(
    parameter int VENUE = 0,
    parameter int TREE_LEVELS = 4,
    localparam int HELD_W = $clog2(2 * TREE_LEVELS + 3)
) (
    input logic clk,
    input logic rst_n,

    input logic unreleased,
    input logic [RELEASE_COUNT_W-1:0] release_count,
    input stamp_t release_stamp,
    input logic backlogged,
    input stamp_t release_time,
    input logic has_credit,
    output logic release_take,
    output logic pay,

    output logic   credit_valid,
    output token_t credit_token,
    output stamp_t credit_tail_key,
    output stamp_t credit_push_key,
    output logic   credit_from_tail,
    output logic   credit_from_push,
    output logic   credit_wanted,
    input  logic   credit_pop,

    output logic   spare_valid,
    output token_t spare_token,
    output stamp_t spare_tail_key,
    output stamp_t spare_push_key,
    output logic   spare_from_tail,
    output logic   spare_from_push,
    output logic   spare_wanted,
    input  logic   spare_pop,
    output logic   spare_push,

    input  logic credit_granted,
    input  logic spare_granted,
    output logic on_time_waiting,
    output logic keyed_late,
    output logic credit_floor_push,
    output logic spare_floor_push,
    output logic spare_floor_open
);

  logic [HELD_W-1:0] spare_held;
  logic [HELD_W-1:0] credit_held;
  logic [HELD_W-1:0] credit_held_next;
  logic [HELD_W-1:0] on_time_left;
  logic credit_room;
  logic spare_room;
  logic late;
  logic late_after;
  logic release_second;
  token_t token;
  // Only the key of a tail token leaves the leaf
  /* verilator lint_off UNUSEDSIGNAL */
  token_t credit_tail_token;
  token_t spare_tail_token;
  /* verilator lint_on UNUSEDSIGNAL */

  // Key a backlogged venue by the later of its stamp and the delayed time
  // A releasable entry is never stamped after the delayed time, so the later
  // of the two is the delayed time and the key needs no compare. A venue stays
  // late while entries that were releasable in a late cycle wait, because its
  // trees may have recorded a clear time past their stamps meanwhile.
  assign late = backlogged || spare_held != '0 || late_after;
  assign token.key = late ? release_time : release_stamp;
  assign keyed_late = late;
  assign token.venue = venue_t'(VENUE);

  // Release one token a cycle into the tree its credit selects
  assign release_take = unreleased && (has_credit ? credit_room : spare_room);
  assign pay = release_take && has_credit;
  assign spare_push = release_take && !has_credit;

  // Raise a tree request only for a token that enters in this cycle
  assign credit_wanted = pay;
  assign spare_wanted = spare_push;
  assign credit_push_key = token.key;
  assign spare_push_key = token.key;
  assign credit_tail_key = credit_tail_token.key;
  assign spare_tail_key = spare_tail_token.key;

  // Hold spare grants while a credit token released on time waits
  assign on_time_waiting = on_time_left != '0;

  // Bound the keys that can still enter each tree, for the floor above
  // The node above reads these in the cycle, and only while the leaf FIFO
  // keeps no head, so the FIFO has room and a candidate released into that
  // tree goes now, bounded by its own key. A candidate without credit goes to
  // the spare tree or waits behind a full one, and every later credit token is
  // keyed late, no earlier than the fresh time. A candidate with credit goes
  // to the credit tree. In the spare tree its key, open, then bounds a second
  // releasable entry, whose stamp is later, and the fresh time bounds a late
  // entry or none.
  assign release_second = release_count > RELEASE_COUNT_W'(1);
  assign credit_floor_push = unreleased && has_credit;
  assign spare_floor_push = unreleased && (!has_credit || (release_second && !late));
  assign spare_floor_open = spare_floor_push && has_credit;

  gz_seq_fifo u_credit_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(pay),
      .push_token(token),
      .room(credit_room),
      .pop(credit_pop),
      .head_valid(credit_valid),
      .head_token(credit_token),
      .tail_token(credit_tail_token),
      .head_from_tail(credit_from_tail),
      .head_from_push(credit_from_push)
  );

  gz_seq_fifo u_spare_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(spare_push),
      .push_token(token),
      .room(spare_room),
      .pop(spare_pop),
      .head_valid(spare_valid),
      .head_token(spare_token),
      .tail_token(spare_tail_token),
      .head_from_tail(spare_from_tail),
      .head_from_push(spare_from_push)
  );

  // Count spare tokens until granted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_held <= '0;
    end else begin
      spare_held <= spare_held + HELD_W'(spare_push) - HELD_W'(spare_granted);
    end
  end

  // Stay late while an entry releasable in a late cycle waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_after <= 1'b0;
    end else begin
      late_after <= late && unreleased;
    end
  end

  // Count credit tokens until granted, and the grants left until the newest
  // one released on time has gone
  assign credit_held_next = credit_held + HELD_W'(pay) - HELD_W'(credit_granted);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_held  <= '0;
      on_time_left <= '0;
    end else begin
      credit_held <= credit_held_next;
      if (pay && !late) begin
        on_time_left <= credit_held_next;
      end else if (credit_granted && on_time_left != '0) begin
        on_time_left <= on_time_left - 1'b1;
      end
    end
  end

endmodule
