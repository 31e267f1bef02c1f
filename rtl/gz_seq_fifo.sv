// Sequencer token FIFO

module gz_seq_fifo
  import gz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic   push,
    input  token_t push_token,
    output logic   room,

    input  logic   pop,
    output logic   head_valid,
    output token_t head_token,
    output token_t tail_token,

    // Source of the next head, for the lookahead compare of the parent
    output logic head_from_tail,
    output logic head_from_push
);

  logic tail_valid;

  assign room = !tail_valid;

  // Pick the source of the next head
  assign head_from_tail = pop && tail_valid;
  assign head_from_push = push && (!head_valid || pop);

  // Track occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      tail_valid <= 1'b0;
    end else begin
      head_valid <= push || tail_valid || (head_valid && !pop);
      tail_valid <= (tail_valid && !pop) || (head_valid && push && !pop);
    end
  end

  // Store tokens
  // The head has a register of its own, with no read mux, so that the merge
  // compare of the next level starts at a flop.
  always_ff @(posedge clk) begin
    if (head_from_tail) begin
      head_token <= tail_token;
    end else if (head_from_push) begin
      head_token <= push_token;
    end
    if (push && head_valid && !pop) begin
      tail_token <= push_token;
    end
  end

endmodule
