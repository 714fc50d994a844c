rtl/pkg/hem_pkg.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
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
rtl/update/hem_maint_ports.sv
rtl/update/hem_maint_seq.sv
formal/hem_proof_pkg.sv
formal/hem_wave_check.sv
formal/tb_formal_wave.sv
formal/tb_sim_wave.sv
