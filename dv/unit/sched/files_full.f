rtl/pkg/hem_pkg.sv
rtl/common/hem_ram_pkg.sv
rtl/common/hem_ram_rows.sv
rtl/common/hem_ram_sp.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_64x256.sv
rtl/update/hem_sched.sv
dv/unit/sched/tb_sched.sv
