rtl/pkg/hem_pkg.sv
rtl/common/hem_ram_pkg.sv
rtl/common/hem_ram_rows.sv
rtl/common/hem_ram_sp.sv
rtl/update/hem_sched.sv
dv/unit/sched/tb_sched.sv
