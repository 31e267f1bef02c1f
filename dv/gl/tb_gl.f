rtl/gz_pkg.sv
+incdir+dv/tb
dv/tb/gz_tb_if.sv
dv/tb/gz_tb_pkg.sv
dv/tb/tb_top.sv
