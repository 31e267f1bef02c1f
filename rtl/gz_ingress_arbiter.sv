// Round-robin arbiter

module gz_ingress_arbiter #(
    parameter  int WIDTH   = 16,
    localparam int INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] request,
    output logic [WIDTH-1:0] grant,
    output logic [INDEX_W-1:0] grant_index,
    output logic grant_valid
);

  logic [INDEX_W-1:0] last_index;
  logic [  WIDTH-1:0] above_last;
  logic [  WIDTH-1:0] masked_request;
  logic [  WIDTH-1:0] masked_grant;
  logic [  WIDTH-1:0] plain_grant;

  // Prefer requests above the last grant
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      above_last[i] = (i > int'(last_index));
    end
  end

  assign masked_request = request & above_last;
  assign masked_grant = masked_request & (~masked_request + 1'b1);
  assign plain_grant = request & (~request + 1'b1);
  assign grant = (masked_request != '0) ? masked_grant : plain_grant;
  assign grant_valid = (request != '0);

  // Encode the one-hot grant
  always_comb begin
    grant_index = '0;
    for (int i = 0; i < WIDTH; i++) begin
      grant_index |= grant[i] ? INDEX_W'(i) : '0;
    end
  end

  // Remember the winner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_index <= INDEX_W'(WIDTH - 1);
    end else if (grant_valid) begin
      last_index <= grant_index;
    end
  end

endmodule
