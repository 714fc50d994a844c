[tasks]
induct
cover

[options]
induct: mode prove
induct: depth 28
cover: mode cover
cover: depth 40

[engines]
induct: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -G TRACKED=1 hem_pkg.sv hem_secded_enc.sv hem_secded_dec.sv hem_secded_word_enc.sv hem_secded_word_dec.sv hem_ram_pkg.sv hem_ram_rows.sv hem_ram_sp.sv hem_ram_1r1w.sv hem_frame.sv hem_delay_line.sv hem_level_mem_free.sv hem_level_stage.sv hem_lane_ingress.sv hem_lane_result.sv hem_vrf_counters.sv hem_lane.sv hem_maint_ports.sv hem_maint_seq.sv hem_wave_check.sv hem_proof_pkg.sv tb_formal_wave.sv --top tb_formal_wave
prep -top tb_formal_wave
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
formal/hem_level_mem_free.sv
rtl/lookup/hem_level_stage.sv
rtl/lookup/hem_lane_ingress.sv
rtl/lookup/hem_lane_result.sv
rtl/lookup/hem_vrf_counters.sv
rtl/lookup/hem_lane.sv
rtl/update/hem_maint_ports.sv
rtl/update/hem_maint_seq.sv
formal/hem_wave_check.sv
formal/hem_proof_pkg.sv
formal/tb_formal_wave.sv
