[tasks]
return
cover

[options]
return: mode prove
return: depth 3
cover: mode cover
cover: depth 40

[engines]
return: smtbmc bitwuzla
cover: smtbmc yices

[script]
return: read_slang -D SYNTHESIS -G INVARIANTS=1 hem_pkg.sv hem_ram_pkg.sv hem_ram_rows.sv hem_ram_1r1w.sv hem_alloc_deferred.sv hem_defer_check.sv tb_formal_defer.sv --top tb_formal_defer
cover: read_slang -D SYNTHESIS hem_pkg.sv hem_ram_pkg.sv hem_ram_rows.sv hem_ram_1r1w.sv hem_alloc_deferred.sv hem_defer_check.sv tb_formal_defer.sv --top tb_formal_defer
prep -top tb_formal_defer
memory_map
opt -fast

[files]
rtl/pkg/hem_pkg.sv
rtl/common/hem_ram_pkg.sv
rtl/common/hem_ram_rows.sv
rtl/common/hem_ram_1r1w.sv
rtl/update/hem_alloc_deferred.sv
formal/hem_defer_check.sv
formal/tb_formal_defer.sv
