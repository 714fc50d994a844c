rtl/pkg/hem_pkg.sv
rtl/common/hem_ram_pkg.sv
rtl/common/hem_ram_rows.sv
rtl/common/hem_ram_sp.sv
rtl/update/hem_vrf_map.sv
formal/hem_vrf_map_check.sv
formal/hem_vrf_map_bind.sv
dv/unit/vrf_map/tb_vrf_map.sv
