// Egress FIFO proof harness

module gz_egress_fifo_formal #(
    parameter int DEPTH = 8,
    parameter int WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic offer,
    input logic out_ready
);

  localparam int COUNT_W = $clog2(DEPTH + 2);

  logic in_valid;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic [WIDTH-1:0] out_data;

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Offer a beat only while the publisher's credit would allow it
  logic [COUNT_W-1:0] held;
  logic handshake;

  assign handshake = out_valid && out_ready;
  assign in_valid  = offer && (held < COUNT_W'(DEPTH + 1));

  // Tag beats in order and expect them back in order
  logic [WIDTH-1:0] expected_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      in_data <= '0;
      expected_data <= '0;
    end else begin
      held <= held + COUNT_W'(in_valid) - COUNT_W'(handshake);
      if (in_valid) in_data <= in_data + 1'b1;
      if (handshake) expected_data <= expected_data + 1'b1;
    end
  end

  gz_egress_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data)
  );

  // Beats leave in order, none lost or repeated
  always_comb begin
    if (rst_n && handshake) assert (out_data == expected_data);
    if (rst_n) assert (held <= COUNT_W'(DEPTH + 1));
  end

endmodule
