// Register-file macro model

module gz_regfile_model #(
    parameter  int WORDS  = 64,
    localparam int WIDTH  = 64,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input logic rclk,
    input logic ren_in,
    input logic [ADDR_W-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [ADDR_W-1:0] waddr_in,
    input logic [WIDTH-1:0] wdata_in,
    input logic [WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory[WORDS];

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
      rdata_out <= {rdata_out[WIDTH-2:0], ~rdata_out[WIDTH-1]};
    end
  end

endmodule
