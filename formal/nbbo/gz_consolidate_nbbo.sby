# Unbounded proof by k-induction of depth 6
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang gz_pkg.sv gz_row_if.sv gz_result_if.sv gz_nbbo_select.sv gz_consolidate_nbbo.sv gz_consolidate_nbbo_fv.sv --top gz_consolidate_nbbo_fv
prep -top gz_consolidate_nbbo_fv

[files]
../../rtl/gz_pkg.sv
../../rtl/gz_row_if.sv
../../rtl/gz_result_if.sv
../../rtl/gz_nbbo_select.sv
../../rtl/gz_consolidate_nbbo.sv
gz_consolidate_nbbo_fv.sv
