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

  logic [WIDTH-1:0] above_last;
  logic [WIDTH-1:0] masked_request;
  logic [WIDTH-1:0] masked_grant;
  logic [WIDTH-1:0] plain_grant;

  // Pick the lowest request, above the last grant first
  // Each bit looks at every lower bit through its own OR tree rather than a
  // carry chain, because the refill grant heads a path through the pool.
  assign masked_request = request & above_last;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      logic [WIDTH-1:0] lower;
      lower = WIDTH'((64'd1 << i) - 64'd1);
      masked_grant[i] = masked_request[i] && ((masked_request & lower) == '0);
      plain_grant[i] = request[i] && ((request & lower) == '0);
    end
  end

  assign grant = (masked_request != '0) ? masked_grant : plain_grant;
  assign grant_valid = (request != '0);

  // Encode the one-hot grant
  always_comb begin
    grant_index = '0;
    for (int i = 0; i < WIDTH; i++) begin
      grant_index |= grant[i] ? INDEX_W'(i) : '0;
    end
  end

  // Remember which requests sit above the winner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_last <= '0;
    end else if (grant_valid) begin
      for (int i = 0; i < WIDTH; i++) begin
        above_last[i] <= ((grant & WIDTH'((64'd1 << i) - 64'd1)) != '0);
      end
    end
  end

endmodule
