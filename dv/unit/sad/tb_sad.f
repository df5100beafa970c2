// Unit testbench; the runner adds the build's RTL list
dv/unit/sad/tb_sad.sv
dv/unit/sad/tb_sad_small.sv
dv/unit/sad/tb_sad_large.sv
