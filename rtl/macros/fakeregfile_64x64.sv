// Register-file macro model, 64 words of 64 bits

module fakeregfile_64x64 (
    input logic rclk,
    input logic ren_in,
    input logic [5:0] raddr_in,
    output logic [63:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [5:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);

  logic [63:0] memory[64];

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read, corrupting undefined cases
  // Bits written at the address being read come out inverted, and a cycle
  // without a read shifts the output left with its inverted top bit fed back.
  // The macro defines neither case. The shift gives no word twice within 127
  // idle cycles, zero words included.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= memory[raddr_in] ^ wmask_in;
      end else begin
        rdata_out <= memory[raddr_in];
      end
    end else begin
      rdata_out <= {rdata_out[62:0], ~rdata_out[63]};
    end
  end

endmodule
