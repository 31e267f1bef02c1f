// Venue service credit

module gz_seq_credit
  import gz_pkg::SHARE_W;
  import gz_pkg::CREDIT_MAX_W;
  import gz_pkg::SHARE_UNIT;
  import gz_pkg::RELEASE_COUNT_W;
#(
    parameter int RESERVED_DEPTH = gz_pkg::RESERVED_DEPTH,
    localparam int BALANCE_W = $clog2(SHARE_UNIT * (2 * RESERVED_DEPTH + 2))
) (
    input logic clk,
    input logic rst_n,

    input logic slot,
    input logic pay,
    input logic [SHARE_W-1:0] share,
    input logic [CREDIT_MAX_W-1:0] credit_max,
    input logic [RELEASE_COUNT_W-1:0] release_count,

    output logic has_credit
);

  localparam logic [BALANCE_W-1:0] UNIT = BALANCE_W'(SHARE_UNIT);
  localparam logic [CREDIT_MAX_W-1:0] CAP_LIMIT = CREDIT_MAX_W'(RESERVED_DEPTH);
  localparam logic [BALANCE_W-1:0] RESET_BALANCE =
      BALANCE_W'(SHARE_UNIT * gz_pkg::RESET_CREDIT_MAX);

  logic [BALANCE_W-1:0] balance;
  logic [CREDIT_MAX_W-1:0] credit_limit;
  logic [BALANCE_W-1:0] cap;
  logic [BALANCE_W-1:0] spent;
  logic [BALANCE_W-1:0] earned;

  // Clamp the cap to the reserved depth; the control block refuses larger values
  assign credit_limit = (credit_max > CAP_LIMIT) ? CAP_LIMIT : credit_max;

  // Keep a credit for every releasable entry on top of the cap
  // A release waits while the leaf FIFO is full, and the token pays only
  // then, so without this the balance would lose what the venue earns
  // meanwhile.
  assign cap = (BALANCE_W'(credit_limit) + BALANCE_W'(release_count)) * UNIT;

  // Pay, earn and cap
  assign spent = pay ? balance - UNIT : balance;
  assign earned = slot ? spent + BALANCE_W'(share) : spent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      balance <= RESET_BALANCE;
    end else begin
      balance <= (earned > cap) ? cap : earned;
    end
  end

  assign has_credit = (balance >= UNIT);

endmodule
