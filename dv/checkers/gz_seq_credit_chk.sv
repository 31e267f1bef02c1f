// Venue credit checker

module gz_seq_credit_chk #(
    parameter int RESERVED_DEPTH = gz_pkg::RESERVED_DEPTH,
    parameter int BALANCE_W = 14
) (
    input logic clk,
    input logic rst_n,
    input logic slot,
    input logic pay,
    input logic [gz_pkg::CREDIT_MAX_W-1:0] credit_max,
    input logic [gz_pkg::RELEASE_COUNT_W-1:0] release_count,
    input logic [BALANCE_W-1:0] balance,
    input logic has_credit
);

  import gz_pkg::SHARE_UNIT;
  import gz_pkg::CREDIT_MAX_W;

  localparam logic [BALANCE_W-1:0] UNIT = BALANCE_W'(SHARE_UNIT);

  logic started;
  logic [BALANCE_W-1:0] cap;
  logic [BALANCE_W-1:0] cap_q;
  logic [CREDIT_MAX_W-1:0] credit_max_q;
  logic [BALANCE_W-1:0] balance_q;
  logic earn_free_q;

  // Cap at the clamped CREDIT_MAX plus one credit for each releasable entry
  assign cap = BALANCE_W'(SHARE_UNIT * ((int'(credit_max) > RESERVED_DEPTH) ? RESERVED_DEPTH :
      int'(credit_max)) + SHARE_UNIT * int'(release_count));

  // Compare against the cap of the previous cycle, as a commit takes a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
    cap_q <= cap;
    credit_max_q <= credit_max;
    balance_q <= balance;
    earn_free_q <= !slot && !pay;
  end

  a_balance_capped :
  assert property (@(posedge clk) disable iff (!rst_n) started && credit_max_q == credit_max |-> balance <= cap_q);

  a_credit_flag :
  assert property (@(posedge clk) disable iff (!rst_n) has_credit == (balance >= UNIT));

  a_pay_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) pay |-> has_credit);

  a_earn_in_slots :
  assert property (@(posedge clk) disable iff (!rst_n) started && earn_free_q |-> balance <= balance_q);

endmodule

bind gz_seq_credit gz_seq_credit_chk #(
    .RESERVED_DEPTH(RESERVED_DEPTH),
    .BALANCE_W(BALANCE_W)
) u_credit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot(slot),
    .pay(pay),
    .credit_max(credit_max),
    .release_count(release_count),
    .balance(balance),
    .has_credit(has_credit)
);
