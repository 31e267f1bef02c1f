rtl/gz_pkg.sv
rtl/gz_config_if.sv
rtl/gz_state_if.sv
rtl/gz_event_if.sv
rtl/gz_queue_if.sv
rtl/macros/gz_regfile_model.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/gz_ram_1r1w.sv
rtl/gz_ingress_arbiter.sv
rtl/gz_ingress_reserved.sv
rtl/gz_ingress_lane.sv
rtl/gz_pool.sv
rtl/gz_ingress.sv
dv/checkers/gz_ingress_chk.sv
dv/unit/ingress/tb_gz_ingress.sv
