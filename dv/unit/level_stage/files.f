rtl/pkg/hem_pkg.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_64x256.sv
rtl/common/hem_secded_enc.sv
rtl/common/hem_secded_dec.sv
rtl/common/hem_secded_word_enc.sv
rtl/common/hem_secded_word_dec.sv
rtl/common/hem_ram_pkg.sv
rtl/common/hem_ram_rows.sv
rtl/common/hem_ram_sp.sv
rtl/lookup/hem_level_mem.sv
rtl/lookup/hem_level_stage.sv
dv/unit/level_stage/tb.sv
