rtl/tme_tile2.sv
dv/unit/tile2/tb_tile2_pkg.sv
dv/unit/tile2/tb_tile2_engine.sv
dv/unit/tile2/tb_tile2_unit.sv
