[tasks]
bmc
induct
cover

[options]
bmc: mode bmc
induct: mode prove
induct: depth 2
cover: mode cover
bmc: depth 36
cover: depth 36

[engines]
bmc: abc bmc3
induct: smtbmc bitwuzla
cover: smtbmc yices

[script]
bmc: read_slang -D SYNTHESIS hem_pkg.sv hem_ram_pkg.sv hem_ram_rows.sv hem_ram_sp.sv hem_ram_1r1w.sv hem_alloc_pkg.sv hem_alloc_accounts.sv hem_alloc_admit.sv hem_alloc_deferred.sv hem_alloc_lists.sv hem_alloc.sv hem_alloc_check.sv hem_proof_pkg.sv tb_formal_alloc.sv --top tb_formal_alloc
cover: read_slang -D SYNTHESIS hem_pkg.sv hem_ram_pkg.sv hem_ram_rows.sv hem_ram_sp.sv hem_ram_1r1w.sv hem_alloc_pkg.sv hem_alloc_accounts.sv hem_alloc_admit.sv hem_alloc_deferred.sv hem_alloc_lists.sv hem_alloc.sv hem_alloc_check.sv hem_proof_pkg.sv tb_formal_alloc.sv --top tb_formal_alloc
induct: read_slang -D SYNTHESIS -G INVARIANTS=1 hem_pkg.sv hem_ram_pkg.sv hem_ram_rows.sv hem_ram_sp.sv hem_ram_1r1w.sv hem_alloc_pkg.sv hem_alloc_accounts.sv hem_alloc_admit.sv hem_alloc_deferred.sv hem_alloc_lists.sv hem_alloc.sv hem_alloc_check.sv hem_proof_pkg.sv tb_formal_alloc.sv --top tb_formal_alloc
prep -top tb_formal_alloc
memory_map
opt -fast

[files]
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
formal/hem_alloc_check.sv
formal/hem_proof_pkg.sv
formal/tb_formal_alloc.sv
