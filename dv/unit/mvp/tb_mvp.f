// Unit testbench; the runner adds the build's RTL list
dv/unit/mvp/tb_mvp.sv
dv/unit/mvp/tb_mvp_small.sv
dv/unit/mvp/tb_mvp_large.sv
