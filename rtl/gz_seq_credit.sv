// Venue service credit

module gz_seq_credit
  import gz_pkg::SHARE_W;
  import gz_pkg::CREDIT_MAX_W;
  import gz_pkg::SHARE_UNIT;
#(
    parameter int RESERVED_DEPTH = gz_pkg::RESERVED_DEPTH,
    localparam int BALANCE_W = $clog2(SHARE_UNIT * (RESERVED_DEPTH + 2))
) (
    input logic clk,
    input logic rst_n,

    input logic slot,
    input logic pay,
    input logic [SHARE_W-1:0] share,
    input logic [CREDIT_MAX_W-1:0] credit_max,

    output logic has_credit
);

  localparam logic [BALANCE_W-1:0] UNIT = BALANCE_W'(SHARE_UNIT);
  localparam logic [CREDIT_MAX_W-1:0] CAP_LIMIT = CREDIT_MAX_W'(RESERVED_DEPTH);
  localparam logic [BALANCE_W-1:0] RESET_BALANCE =
      BALANCE_W'(SHARE_UNIT * gz_pkg::RESET_CREDIT_MAX);

  logic [BALANCE_W-1:0] balance;
  logic [BALANCE_W-1:0] cap;
  logic [BALANCE_W-1:0] spent;
  logic [BALANCE_W-1:0] earned;

  // Clamp the cap to the reserved depth; the control block refuses larger values
  always_comb begin
    if (credit_max > CAP_LIMIT) begin
      cap = BALANCE_W'(SHARE_UNIT * RESERVED_DEPTH);
    end else begin
      cap = BALANCE_W'(credit_max) * UNIT;
    end
  end

  // Pay, earn and cap
  assign spent  = pay ? balance - UNIT : balance;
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
