rtl/tme_pkg.sv
rtl/tme_sad_pus.sv
rtl/tme_sad.sv
dv/unit/sad/tb_sad.sv
dv/unit/sad/tb_sad_small.sv
dv/unit/sad/tb_sad_large.sv
