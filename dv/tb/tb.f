+incdir+dv/tb
+incdir+dv/tests
-f rtl/hem.f
rtl/update/hem_tree_engine_check.sv
-y dv/models
+libext+.sv
dv/tb/hem_ref_pkg.sv
dv/tb/hem_tb_pkg.sv
dv/tb/hem_tb_axi_mem.sv
dv/tb/hem_tb_axil.sv
dv/tb/hem_tb_cov.sv
dv/tb/tb_hem_top.sv
