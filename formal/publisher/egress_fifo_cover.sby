# Reachability for the egress FIFO proof: both tagged beats leaving after a
# pass through the RAM, a bypassed beat followed by one from the RAM, the
# fullest RAM under the credit limit, a pointer wrap and a bypass under
# backpressure.
# Cover, 16 cycles from reset, same harness as gz_egress_fifo. The last goal
# is reached at step 13.
[options]
mode cover
depth 16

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
