[tasks]
order
cover

[options]
order: mode prove
order: depth 16
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS hem_pkg.sv hem_secded_enc.sv hem_secded_dec.sv hem_secded_word_enc.sv hem_secded_word_dec.sv hem_ram_pkg.sv hem_ram_rows.sv hem_ram_sp.sv hem_ram_1r1w.sv hem_frame.sv hem_delay_line.sv hem_level_mem.sv hem_level_stage.sv hem_lane_ingress.sv hem_lane_result.sv hem_vrf_counters.sv hem_lane.sv hem_lane_check.sv tb_formal_lane.sv --top tb_formal_lane
prep -top tb_formal_lane
memory_map
opt -fast

[files]
rtl/pkg/hem_pkg.sv
rtl/common/hem_secded_enc.sv
rtl/common/hem_secded_dec.sv
rtl/common/hem_secded_word_enc.sv
rtl/common/hem_secded_word_dec.sv
rtl/common/hem_ram_pkg.sv
rtl/common/hem_ram_rows.sv
rtl/common/hem_ram_sp.sv
rtl/common/hem_ram_1r1w.sv
rtl/lookup/hem_frame.sv
rtl/lookup/hem_delay_line.sv
rtl/lookup/hem_level_mem.sv
rtl/lookup/hem_level_stage.sv
rtl/lookup/hem_lane_ingress.sv
rtl/lookup/hem_lane_result.sv
rtl/lookup/hem_vrf_counters.sv
rtl/lookup/hem_lane.sv
formal/hem_lane_check.sv
formal/tb_formal_lane.sv
