// Op with merged row

interface gz_row_if;
  import gz_pkg::*;

  logic valid;
  op_t  op;
  row_t row;

  modport source(output valid, output op, output row);
  modport sink(input valid, input op, input row);
endinterface
