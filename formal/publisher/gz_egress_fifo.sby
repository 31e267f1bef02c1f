# Egress FIFO order: every beat leaves once, in arrival order, and none is
# lost, under the publisher's credit limit of DEPTH + 1 beats.
# Unbounded: k-induction at depth 3, with the step's invariants written as
# assertions in the checker (pointers, counts) and the harness (the place of
# each tagged beat in the stored stream).
# Reduced to DEPTH 8 and 2-bit beats. Two beats chosen by a free input are
# tagged 1 and 2 and all others carry 0, which covers every pair of beats
# because the FIFO never looks at its data.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -G DEPTH=8 -G WIDTH=2 gz_pkg.sv gz_ram_1r1w.sv gz_egress_fifo.sv gz_egress_fifo_chk.sv gz_egress_fifo_layout.sv gz_egress_fifo_formal.sv --top gz_egress_fifo_formal
prep -top gz_egress_fifo_formal
memory_map
opt -fast

[files]
../../rtl/gz_pkg.sv
../../rtl/gz_ram_1r1w.sv
../../rtl/gz_egress_fifo.sv
../../dv/checkers/gz_egress_fifo_chk.sv
gz_egress_fifo_layout.sv
gz_egress_fifo_formal.sv
