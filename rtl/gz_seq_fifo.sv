// Sequencer token FIFO

module gz_seq_fifo
  import gz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   push,
    input token_t push_token,
    output logic  room,

    input  logic   pop,
    output logic   head_valid,
    output token_t head_token
);

  localparam int DEPTH = 2;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [COUNT_W-1:0] count;
  logic read_index;
  logic write_index;
  token_t entries[DEPTH];

  assign room = (count < FULL);
  assign head_valid = (count != '0);
  assign head_token = entries[read_index];

  // Track occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      read_index <= 1'b0;
      write_index <= 1'b0;
    end else begin
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
      if (push) begin
        write_index <= ~write_index;
      end
      if (pop) begin
        read_index <= ~read_index;
      end
    end
  end

  // Store tokens
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_index] <= push_token;
    end
  end

endmodule
