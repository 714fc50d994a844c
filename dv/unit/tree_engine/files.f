rtl/pkg/hem_pkg.sv
-y rtl/update
-y rtl/common
+libext+.sv
rtl/update/hem_walk_ctrl.sv
rtl/update/hem_tree_engine.sv
rtl/update/hem_tree_engine_check.sv
dv/unit/tree_engine/tb_tree_engine_ref_pkg.sv
dv/unit/tree_engine/tb_tree_engine_env_pkg.sv
dv/unit/tree_engine/tb_tree_engine.sv
