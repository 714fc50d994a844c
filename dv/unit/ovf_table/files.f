rtl/pkg/hem_pkg.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
rtl/common/hem_ram_pkg.sv
rtl/common/hem_ram_rows.sv
rtl/common/hem_ram_1r1w.sv
rtl/lookup/hem_ovf_match.sv
rtl/lookup/hem_ovf_table.sv
dv/unit/ovf_table/tb_ovf_table.sv
