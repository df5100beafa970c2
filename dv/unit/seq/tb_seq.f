// Unit testbench; the runner adds the build's RTL list
dv/unit/seq/tb_seq_model_pkg.sv
dv/unit/seq/tb_seq.sv
dv/unit/seq/tb_seq_small.sv
dv/unit/seq/tb_seq_large.sv
