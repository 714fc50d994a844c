rtl/pkg/hem_pkg.sv
rtl/common/hem_reset_sync.sv
rtl/common/hem_secded_enc.sv
rtl/common/hem_secded_dec.sv
rtl/common/hem_secded_word_enc.sv
rtl/common/hem_secded_word_dec.sv
rtl/common/hem_ram_pkg.sv
rtl/common/hem_ram_rows.sv
rtl/common/hem_ram_sp.sv
rtl/common/hem_fifo.sv
rtl/common/hem_port_open.sv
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
rtl/update/hem_tree_engine_check.sv
formal/tb_formal_e2e.sv
formal/tb_sim_e2e.sv
