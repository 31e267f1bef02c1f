// Round-robin arbiter

module gz_ingress_arbiter #(
    parameter  int WIDTH   = 16,
    localparam int INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] request,
    input logic ready,
    output logic [WIDTH-1:0] pick,
    output logic [INDEX_W-1:0] pick_index,
    output logic [WIDTH-1:0] grant,
    output logic grant_valid
);

  logic [WIDTH-1:0] above_last;
  logic [WIDTH-1:0] masked_request;
  logic [WIDTH-1:0] masked_grant;
  logic [WIDTH-1:0] plain_grant;

  // Mark the bits that have a set bit below them
  // The doubling steps give every bit an OR tree of log2(WIDTH) levels
  // rather than a carry chain, because the spill grant heads paths through
  // the pool and the lanes.
  function automatic logic [WIDTH-1:0] any_below(logic [WIDTH-1:0] bits);
    logic [WIDTH-1:0] below;
    below = bits << 1;
    for (int span = 1; span < WIDTH; span = span * 2) begin
      below = below | (below << span);
    end
    return below;
  endfunction

  // Pick the lowest request, above the last grant first
  assign masked_request = request & above_last;
  assign masked_grant = masked_request & ~any_below(masked_request);
  assign plain_grant = request & ~any_below(request);

  assign pick = (masked_request != '0) ? masked_grant : plain_grant;

  // Encode the pick
  always_comb begin
    pick_index = '0;
    for (int i = 0; i < WIDTH; i++) begin
      pick_index |= pick[i] ? INDEX_W'(i) : '0;
    end
  end

  // Grant the pick while ready
  // The ready flag gates the pick last, so the request logic does not wait
  // for it. A user that acts only on a grant can take the pick and its index
  // instead, which come one gate earlier.
  assign grant = pick & {WIDTH{ready}};
  assign grant_valid = (request != '0) && ready;

  // Remember which requests sit above the winner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_last <= '0;
    end else if (grant_valid) begin
      above_last <= any_below(grant);
    end
  end

endmodule
