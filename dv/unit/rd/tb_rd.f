rtl/tme_pkg.sv
rtl/common/tme_fifo.sv
rtl/tme_rd.sv
dv/unit/rd/tb_rd.sv
dv/unit/rd/tb_rd_small.sv
dv/unit/rd/tb_rd_large.sv
