rtl/pkg/hem_pkg.sv
rtl/update/hem_walk_rewrite.sv
rtl/update/hem_range_walk.sv
dv/unit/range_walk/tb_range_walk.sv
