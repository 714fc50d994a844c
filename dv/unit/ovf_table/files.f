rtl/pkg/hem_pkg.sv
rtl/lookup/hem_ovf_match.sv
rtl/lookup/hem_ovf_table.sv
dv/unit/ovf_table/tb_ovf_table.sv
