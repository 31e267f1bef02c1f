// Op with consolidated result

interface gz_result_if #(
    parameter int RESULT_W = gz_pkg::NBBO_RESULT_W
);
  import gz_pkg::*;

  logic valid;
  op_t op;
  logic [RESULT_W-1:0] result;
  market_flags_t flags;

  modport source(output valid, output op, output result, output flags);
  modport sink(input valid, input op, input result, input flags);
endinterface
