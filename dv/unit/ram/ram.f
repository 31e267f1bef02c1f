rtl/macros/gz_regfile_model.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/gz_ram_1r1w.sv
dv/unit/ram/ram_case.sv
dv/unit/ram/tb_gz_ram_1r1w.sv
