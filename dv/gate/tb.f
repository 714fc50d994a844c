+incdir+dv/tb
+incdir+dv/gate
dv/tb/hem_ref_pkg.sv
dv/tb/hem_tb_pkg.sv
dv/tb/hem_tb_axi_mem.sv
dv/tb/hem_tb_axil.sv
dv/gate/tb_gate_dut.sv
dv/gate/tb_gate.sv
