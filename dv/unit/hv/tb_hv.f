// Unit testbench; the runner adds the build's RTL list
dv/unit/hv/tb_hv.sv
dv/unit/hv/tb_hv_small.sv
dv/unit/hv/tb_hv_large.sv
dv/unit/hv/tb_hv_tile.sv
