// Egress credit and output sequence interface

interface gz_credit_if;
  import gz_pkg::*;

  // Issue side
  logic issue;
  logic [$clog2(EGRESS_DEPTH + 2):0] outstanding;

  // Publisher side
  logic [1:0] returned;
  logic [SEQ_W-1:0] next_sequence;

  modport sequencer(output issue, output outstanding, input returned);
  modport publisher(output returned, output next_sequence);
  modport monitor(input issue, input outstanding, input returned, input next_sequence);
endinterface
