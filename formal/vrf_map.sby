[tasks]
refusal
cover

[options]
refusal: mode prove
refusal: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS hem_pkg.sv hem_ram_pkg.sv hem_ram_rows.sv hem_ram_sp.sv hem_vrf_map.sv hem_vrf_map_check.sv tb_formal_vrf_map.sv --top tb_formal_vrf_map
prep -top tb_formal_vrf_map
memory_map
opt -fast

[files]
rtl/pkg/hem_pkg.sv
rtl/common/hem_ram_pkg.sv
rtl/common/hem_ram_rows.sv
rtl/common/hem_ram_sp.sv
rtl/update/hem_vrf_map.sv
formal/hem_vrf_map_check.sv
formal/tb_formal_vrf_map.sv
