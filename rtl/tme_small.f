// Small build sources, paths from the repository root
rtl/tme_pkg.sv
rtl/common/tme_ram_sp.sv
rtl/common/tme_ram_1r1w.sv
rtl/common/tme_fifo.sv
rtl/common/tme_skid.sv
rtl/tme_rd.sv
rtl/tme_sad_pus.sv
rtl/tme_sad.sv
rtl/tme_out_rec.sv
rtl/tme_out_field.sv
rtl/tme_out.sv
rtl/tme_top_small.sv
