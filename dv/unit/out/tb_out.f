dv/unit/out/tb_out.sv
dv/unit/out/tb_out_small.sv
dv/unit/out/tb_out_large.sv
