rtl/pkg/hem_pkg.sv
rtl/update/hem_maint_ports.sv
rtl/update/hem_maint_seq.sv
dv/unit/maint_seq/tb_maint_seq.sv
