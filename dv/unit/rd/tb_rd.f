rtl/tme_pkg.sv
rtl/common/tme_ram_pkg.sv
rtl/common/tme_ram_1r1w.sv
rtl/common/tme_fifo.sv
rtl/tme_rd.sv
dv/unit/rd/tb_rd.sv
dv/unit/rd/tb_rd_small.sv
dv/unit/rd/tb_rd_large.sv
