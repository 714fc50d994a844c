[tasks]
bmc

# Both commands complete by cycle 83 in every run of e2e_check, and the
# harness asserts that they do by cycle 104. A lookup answers 12 cycles after
# its accept, so a depth of 120 checks every answer given across both
# commands.
[options]
bmc: mode bmc
bmc: depth 120

# The bit-level engine is used with its default solver, which reaches depth
# 64 in 50 s. With the model first reduced by dc2 and scorr, Glucose (bmc3
# -g) took 130 s to depth 64 and CaDiCaL (bmc3 -c) 59 s to depth 29.
[engines]
bmc: abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -D HEM_PROOF_WIDTHS hem_pkg.sv hem_secded_enc.sv hem_secded_dec.sv hem_secded_word_enc.sv hem_secded_word_dec.sv hem_ram_pkg.sv hem_ram_rows.sv hem_ram_sp.sv hem_ram_1r1w.sv hem_frame.sv hem_delay_line.sv hem_level_mem.sv hem_level_stage.sv hem_lane_ingress.sv hem_lane_result.sv hem_vrf_counters.sv hem_lane.sv hem_maint_ports.sv hem_maint_seq.sv hem_alloc_pkg.sv hem_alloc_accounts.sv hem_alloc_admit.sv hem_alloc_deferred.sv hem_alloc_lists.sv hem_alloc.sv hem_cmd_range.sv hem_cmd_check.sv hem_path_capture.sv hem_maint_ecc.sv hem_probe_path.sv hem_leaf_edit.sv hem_wave_build.sv hem_cmd_outcome.sv hem_decision.sv hem_pass_seq.sv hem_pop_seq.sv hem_split_plan.sv hem_node_halves.sv hem_node_split.sv hem_merge_plan.sv hem_sibling_read.sv hem_node_join.sv hem_cascade.sv hem_write_set.sv hem_engine_ports.sv hem_internal_fix.sv hem_wave_issue.sv hem_walk_rewrite.sv hem_walk_path.sv hem_walk_resume.sv hem_walk_waves.sv hem_range_walk.sv hem_walk_ctrl.sv hem_walk_step.sv hem_tree_engine.sv tb_formal_e2e.sv --top tb_formal_e2e
prep -top tb_formal_e2e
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
rtl/update/hem_maint_ports.sv
rtl/update/hem_maint_seq.sv
rtl/update/hem_alloc_pkg.sv
rtl/update/hem_alloc_accounts.sv
rtl/update/hem_alloc_admit.sv
rtl/update/hem_alloc_deferred.sv
rtl/update/hem_alloc_lists.sv
rtl/update/hem_alloc.sv
rtl/update/hem_cmd_range.sv
rtl/update/hem_cmd_check.sv
rtl/update/hem_path_capture.sv
rtl/update/hem_maint_ecc.sv
rtl/update/hem_probe_path.sv
rtl/update/hem_leaf_edit.sv
rtl/update/hem_wave_build.sv
rtl/update/hem_cmd_outcome.sv
rtl/update/hem_decision.sv
rtl/update/hem_pass_seq.sv
rtl/update/hem_pop_seq.sv
rtl/update/hem_split_plan.sv
rtl/update/hem_node_halves.sv
rtl/update/hem_node_split.sv
rtl/update/hem_merge_plan.sv
rtl/update/hem_sibling_read.sv
rtl/update/hem_node_join.sv
rtl/update/hem_cascade.sv
rtl/update/hem_write_set.sv
rtl/update/hem_engine_ports.sv
rtl/update/hem_internal_fix.sv
rtl/update/hem_wave_issue.sv
rtl/update/hem_walk_rewrite.sv
rtl/update/hem_walk_path.sv
rtl/update/hem_walk_resume.sv
rtl/update/hem_walk_waves.sv
rtl/update/hem_range_walk.sv
rtl/update/hem_walk_ctrl.sv
rtl/update/hem_walk_step.sv
rtl/update/hem_tree_engine.sv
formal/tb_formal_e2e.sv
