// Chunked event counter

module gz_csr_counter #(
    parameter  int WIDTH   = 48,
    parameter  int CHUNK_W = 16,
    localparam int CHUNKS  = WIDTH / CHUNK_W
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic count_event,
    output logic [WIDTH-1:0] count
);

  localparam logic [CHUNK_W-1:0] LAST_BEFORE_FULL = {{(CHUNK_W - 1) {1'b1}}, 1'b0};

  logic [CHUNKS-1:0] carry;
  logic [CHUNKS-2:0] chunk_full;

  if (CHUNKS < 2 || CHUNKS * CHUNK_W != WIDTH) begin : g_chunk_error
    $error("gz_csr_counter: WIDTH must be at least two chunks of %0d bits", CHUNK_W);
  end

  // Chain the carries through the registered full flags
  assign carry[0] = count_event;
  for (genvar chunk = 1; chunk < CHUNKS; chunk++) begin : g_carry
    assign carry[chunk] = carry[chunk-1] && chunk_full[chunk-1];
  end

  // Step each chunk and its full flag
  // The flag is set in the cycle its chunk becomes all ones, so no chunk
  // waits on a compare of the chunks below it. A clear takes priority, so an
  // event in the clear cycle is lost.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      chunk_full <= '0;
    end else if (clear) begin
      count <= '0;
      chunk_full <= '0;
    end else begin
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        if (carry[chunk]) begin
          count[chunk*CHUNK_W+:CHUNK_W] <= count[chunk*CHUNK_W+:CHUNK_W] + 1'b1;
        end
      end
      for (int chunk = 0; chunk < CHUNKS - 1; chunk++) begin
        if (carry[chunk]) begin
          chunk_full[chunk] <= (count[chunk*CHUNK_W+:CHUNK_W] == LAST_BEFORE_FULL);
        end
      end
    end
  end

endmodule
