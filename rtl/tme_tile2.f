// Two-engine tile block sources, paths from the repository root
-f rtl/tme_common.f
rtl/tme_top_tile.sv
rtl/tme_tile2.sv
