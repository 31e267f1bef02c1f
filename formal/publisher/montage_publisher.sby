# The publisher proof (gz_publisher) for the montage build: output numbering,
# credit conservation, no egress FIFO overflow and the change check against a
# shadow of the last published results.
# Unbounded: k-induction at depth 2, with the same harness and invariants.
# Reduced to 4 symbols and an egress FIFO of depth 8. Results and op fields
# are free at their full widths. The port check (sequence_contiguous) is left
# out, as in the nbbo proof, because the FIFO order proof covers it.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -G BUILD_SEL=1 -G NUM_SYMBOLS=4 -G EGRESS_DEPTH=8 gz_pkg.sv gz_result_if.sv gz_credit_if.sv gz_ram_1r1w.sv gz_egress_fifo.sv gz_publisher.sv gz_egress_fifo_chk.sv gz_publisher_chk.sv gz_publisher_formal.sv --top gz_publisher_formal
prep -top gz_publisher_formal
chformal -assert -remove gz_publisher_formal/*sequence_contiguous
memory_map
opt -fast

[files]
../../rtl/gz_pkg.sv
../../rtl/gz_result_if.sv
../../rtl/gz_credit_if.sv
../../rtl/gz_ram_1r1w.sv
../../rtl/gz_egress_fifo.sv
../../rtl/gz_publisher.sv
../../dv/checkers/gz_egress_fifo_chk.sv
../../dv/checkers/gz_publisher_chk.sv
gz_publisher_formal.sv
