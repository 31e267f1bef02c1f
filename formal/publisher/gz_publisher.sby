# Contiguous output sequence numbers, no egress overflow, credit conservation
# and the change check against a shadow of the last published results.
# Bounded at 20 cycles from reset, nbbo build, 4 symbols, egress depth 8.
# The cover proof shows the fullest egress RAM by step 15 and a pointer wrap
# by step 17, so both lie inside this depth.
[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -G BUILD_SEL=0 -G NUM_SYMBOLS=4 -G EGRESS_DEPTH=8 gz_pkg.sv gz_result_if.sv gz_credit_if.sv gz_ram_1r1w.sv gz_egress_fifo.sv gz_publisher.sv gz_egress_fifo_chk.sv gz_publisher_chk.sv gz_publisher_formal.sv --top gz_publisher_formal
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
