rtl/tme_win_ring.sv
rtl/tme_win_strips.sv
rtl/tme_win_fetch.sv
rtl/tme_win_src.sv
rtl/tme_win.sv
rtl/tme_hv_array.sv
rtl/tme_hv_hring.sv
rtl/tme_hv_vring.sv
rtl/tme_hv_src.sv
rtl/tme_hv_intake.sv
rtl/tme_hv.sv
dv/unit/hv/tb_win_hv.sv
dv/unit/hv/tb_win_hv_small.sv
dv/unit/hv/tb_win_hv_large.sv
