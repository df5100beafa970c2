// Unit testbench; the runner adds the build's RTL list
dv/unit/winread/tb_win_read.sv
dv/unit/winread/tb_win_read_small.sv
dv/unit/winread/tb_win_read_large.sv
dv/unit/winread/tb_win_read_tile.sv
