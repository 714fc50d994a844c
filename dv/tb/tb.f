+incdir+dv/tb
+incdir+dv/tests
-f rtl/hem.f
-y dv/models
+libext+.sv
dv/tb/hem_ref_pkg.sv
dv/tb/hem_tb_pkg.sv
dv/tb/hem_tb_axi_mem.sv
dv/tb/hem_tb_axil.sv
dv/tb/hem_tb_cov.sv
dv/tb/tb_hem_top.sv
