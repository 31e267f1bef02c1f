// Sequencer token FIFO checker

module gz_seq_fifo_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic room,
    input logic pop,
    input logic head_valid,
    input logic tail_valid
);

  // Handshakes
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> room)
  else $error("token pushed into a full sequencer FIFO");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("token popped from an empty sequencer FIFO");

  // Occupancy
  a_tail_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid |-> head_valid)
  else $error("sequencer FIFO holds a tail token without a head");

endmodule

bind gz_seq_fifo gz_seq_fifo_chk u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .room(room),
    .pop(pop),
    .head_valid(head_valid),
    .tail_valid(tail_valid)
);
