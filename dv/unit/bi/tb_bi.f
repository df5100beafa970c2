dv/unit/bi/tb_bi.sv
