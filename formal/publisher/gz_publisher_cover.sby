# Reachability of the publisher hazards: a forward from an op whose write
# met its read, a gap op that repeats the last result, a bypass under
# backpressure, the fullest egress RAM and a pointer wrap.
# Cover, 20 cycles from reset, nbbo build, same harness as gz_publisher. The
# last goal is reached at step 17.
[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -G BUILD_SEL=0 -G NUM_SYMBOLS=4 -G EGRESS_DEPTH=8 gz_pkg.sv gz_result_if.sv gz_credit_if.sv gz_ram_1r1w.sv gz_egress_fifo.sv gz_publisher.sv gz_egress_fifo_chk.sv gz_publisher_chk.sv gz_publisher_formal.sv --top gz_publisher_formal
prep -top gz_publisher_formal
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
