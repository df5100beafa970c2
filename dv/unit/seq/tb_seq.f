rtl/tme_pkg.sv
rtl/tme_seq_walk.sv
rtl/tme_seq_move.sv
rtl/tme_seq.sv
dv/unit/seq/tb_seq_model_pkg.sv
dv/unit/seq/tb_seq.sv
dv/unit/seq/tb_seq_small.sv
dv/unit/seq/tb_seq_large.sv
