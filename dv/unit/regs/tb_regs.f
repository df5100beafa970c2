dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_regs_small.sv
dv/unit/regs/tb_regs_large.sv
