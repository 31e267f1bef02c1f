# Unbounded proof by property-directed reachability
[options]
mode prove

[engines]
abc pdr

[script]
read_slang gz_pkg.sv gz_op_if.sv gz_row_if.sv gz_ram_1r1w.sv gz_quote_table.sv gz_quote_table_fv.sv --top gz_quote_table_fv
prep -top gz_quote_table_fv
memory_map
opt -fast

[files]
../../rtl/gz_pkg.sv
../../rtl/gz_op_if.sv
../../rtl/gz_row_if.sv
../../rtl/gz_ram_1r1w.sv
../../rtl/gz_quote_table.sv
gz_quote_table_fv.sv
