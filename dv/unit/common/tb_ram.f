dv/unit/common/tb_ram_sp.sv
dv/unit/common/tb_ram_1r1w.sv
dv/unit/common/tb_ram.sv
