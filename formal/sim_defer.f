rtl/pkg/hem_pkg.sv
rtl/common/hem_ram_pkg.sv
rtl/common/hem_ram_rows.sv
rtl/common/hem_ram_sp.sv
rtl/common/hem_ram_1r1w.sv
rtl/update/hem_alloc_pkg.sv
rtl/update/hem_alloc_accounts.sv
rtl/update/hem_alloc_admit.sv
rtl/update/hem_alloc_deferred.sv
rtl/update/hem_alloc_lists.sv
rtl/update/hem_alloc.sv
formal/hem_defer_check.sv
formal/hem_defer_bind.sv
dv/unit/alloc/tb_alloc.sv
