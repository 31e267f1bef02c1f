// One-read one-write RAM wrapper

module gz_ram_1r1w #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    parameter int READ_LATENCY = 1,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic write_enable,
    input logic [ADDR_W-1:0] write_address,
    input logic [WIDTH-1:0] write_data,
    input logic read_enable,
    input logic [ADDR_W-1:0] read_address,
    output logic [WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] memory[DEPTH];
  logic [WIDTH-1:0] read_stage[READ_LATENCY];

  // Write port
  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory[write_address] <= write_data;
    end
  end

  // Read port with collision corruption
  // A same-address read and write returns the inverted old word, because a
  // real macro does not define that case and no caller may rely on it.
  always_ff @(posedge clk) begin
    if (read_enable) begin
      if (write_enable && (write_address == read_address)) begin
        read_stage[0] <= ~memory[read_address];
      end else begin
        read_stage[0] <= memory[read_address];
      end
    end
  end

  // Output pipeline
  for (genvar stage = 1; stage < READ_LATENCY; stage++) begin : g_pipe
    always_ff @(posedge clk) begin
      read_stage[stage] <= read_stage[stage-1];
    end
  end

  assign read_data = read_stage[READ_LATENCY-1];

endmodule
