// Unit testbench; the runner adds the build's RTL list
dv/unit/rd/tb_rd.sv
dv/unit/rd/tb_rd_small.sv
dv/unit/rd/tb_rd_large.sv
