rtl/tme_hv_array.sv
rtl/tme_hv_hring.sv
rtl/tme_hv_vring.sv
rtl/tme_hv_src.sv
rtl/tme_hv_intake.sv
rtl/tme_hv.sv
dv/unit/hv/tb_hv.sv
dv/unit/hv/tb_hv_small.sv
dv/unit/hv/tb_hv_large.sv
