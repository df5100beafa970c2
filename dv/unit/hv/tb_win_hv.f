// Unit testbench; the runner adds the build's RTL list
dv/unit/hv/tb_win_hv.sv
dv/unit/hv/tb_win_hv_small.sv
dv/unit/hv/tb_win_hv_large.sv
dv/unit/hv/tb_win_hv_tile.sv
