// Op stream interface

interface gz_op_if;
  import gz_pkg::*;

  logic valid;
  op_t  op;

  modport source(output valid, output op);
  modport sink(input valid, input op);
endinterface
