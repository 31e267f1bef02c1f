// Op with consolidated result

interface gz_result_if #(
    parameter int RESULT_W = gz_pkg::NBBO_RESULT_W
);
  import gz_pkg::*;

  // Early symbol for the last-value read, LOOKUP_LEAD cycles ahead of its result
  logic lookup_valid;
  symbol_t lookup_symbol;

  logic valid;
  op_t op;
  logic [RESULT_W-1:0] result;

  modport source(output lookup_valid, output lookup_symbol, output valid, output op, output result);
  modport sink(input lookup_valid, input lookup_symbol, input valid, input op, input result);
endinterface
