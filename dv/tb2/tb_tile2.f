// tme_tile2 testbench and reference model; the runner adds the block's RTL list and define
dv/model/tme_mem.c
dv/model/tme_model.c
dv/model/tme_search.c
dv/model/tme_refine.c
+incdir+dv/tests
+incdir+dv/tb2
dv/tb/tme_tb_pkg.sv
dv/tb/tme_tb_check_pkg.sv
dv/tb/tme_tb_env_pkg.sv
dv/tb2/tme_tb2_env_pkg.sv
dv/tb2/tme_tb2_tests_pkg.sv
dv/tb/tme_tb_apb.sv
dv/tb/tme_tb_dram.sv
dv/tb/tme_tb_sink.sv
dv/tb2/tb_tile2.sv
