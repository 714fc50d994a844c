[tasks]
bound
gap

[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
bound: read_slang -D SYNTHESIS hem_pkg.sv hem_ram_pkg.sv hem_ram_rows.sv hem_ram_sp.sv hem_sched.sv hem_sched_check.sv tb_formal_sched.sv --top tb_formal_sched
gap: read_slang -D SYNTHESIS -G CHECK_RULES=0 -G CHECK_BOUND=0 -G CHECK_GAP=1 hem_pkg.sv hem_ram_pkg.sv hem_ram_rows.sv hem_ram_sp.sv hem_sched.sv hem_sched_check.sv tb_formal_sched.sv --top tb_formal_sched
prep -top tb_formal_sched
memory_map
opt -fast

[files]
rtl/pkg/hem_pkg.sv
rtl/common/hem_ram_pkg.sv
rtl/common/hem_ram_rows.sv
rtl/common/hem_ram_sp.sv
rtl/update/hem_sched.sv
formal/hem_sched_check.sv
formal/tb_formal_sched.sv
