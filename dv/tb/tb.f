-f rtl/gz.f
+incdir+dv/tb
dv/tb/gz_tb_if.sv
dv/tb/gz_tb_pkg.sv
-f dv/checkers/checkers.f
dv/tb/tb_top.sv
dv/tb/gz_checker_tap.sv
