// Event counter checker

module gz_csr_counter_chk #(
    parameter int WIDTH = 48,
    parameter int CHUNK_W = 16,
    localparam int CHUNKS = WIDTH / CHUNK_W
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] count,
    input logic [CHUNKS-2:0] chunk_full
);

  // Full flags
  for (genvar chunk = 0; chunk < CHUNKS - 1; chunk++) begin : g_chunk
    a_full_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        chunk_full[chunk] == (&count[chunk*CHUNK_W+:CHUNK_W]))
    else $error("counter chunk %0d full flag does not match its value", chunk);
  end

endmodule

bind gz_csr_counter gz_csr_counter_chk #(
    .WIDTH  (WIDTH),
    .CHUNK_W(CHUNK_W)
) u_counter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .count(count),
    .chunk_full(chunk_full)
);
