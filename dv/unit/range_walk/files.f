rtl/pkg/hem_pkg.sv
rtl/update/hem_walk_rewrite.sv
rtl/update/hem_walk_path.sv
rtl/update/hem_walk_resume.sv
rtl/update/hem_walk_waves.sv
rtl/update/hem_range_walk.sv
dv/unit/range_walk/tb_range_walk.sv
