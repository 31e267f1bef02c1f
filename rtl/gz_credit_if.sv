// Egress credit and output sequence interface

interface gz_credit_if;
  import gz_pkg::*;

  // Issue side
  logic issue;

  // Publisher side
  logic [1:0] returned;
  logic [SEQ_W-1:0] next_sequence;

  // Publisher events, in issue order, for the commit tracking
  logic checked;
  logic published;
  logic departed;

  modport sequencer(output issue, input returned);
  modport publisher(
      output returned,
      output next_sequence,
      output checked,
      output published,
      output departed
  );

  modport monitor(
      input issue,
      input returned,
      input next_sequence,
      input checked,
      input published,
      input departed
  );
endinterface
