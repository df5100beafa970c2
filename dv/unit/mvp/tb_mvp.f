rtl/tme_pkg.sv
rtl/common/tme_ram_1r1w.sv
rtl/tme_mvp_track.sv
rtl/tme_mvp.sv
dv/unit/mvp/tb_mvp.sv
dv/unit/mvp/tb_mvp_small.sv
dv/unit/mvp/tb_mvp_large.sv
