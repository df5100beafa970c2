dv/model/tme_mem.c
dv/model/tme_model.c
dv/model/tme_search.c
dv/model/tme_refine.c
dv/unit/fme/tb_fme_model.c
dv/unit/fme/tb_fme.sv
dv/unit/fme/tb_fme_small.sv
dv/unit/fme/tb_fme_large.sv
