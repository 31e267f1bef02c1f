# Egress FIFO order (beats leave in the order they came, none lost or
# repeated) and no overflow, under the publisher's credit limit of depth + 1.
# Bounded at 20 cycles from reset, depth 8, with 4-bit beats tagged in order.
[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -G DEPTH=8 -G WIDTH=4 gz_pkg.sv gz_ram_1r1w.sv gz_egress_fifo.sv gz_egress_fifo_chk.sv gz_egress_fifo_formal.sv --top gz_egress_fifo_formal
prep -top gz_egress_fifo_formal
memory_map
opt -fast

[files]
../../rtl/gz_pkg.sv
../../rtl/gz_ram_1r1w.sv
../../rtl/gz_egress_fifo.sv
../../dv/checkers/gz_egress_fifo_chk.sv
gz_egress_fifo_formal.sv
