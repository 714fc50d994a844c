// Binds the scheduler's proof checker into it for simulation.
bind hem_sched hem_sched_check #(
    .CFG      (CFG),
    .GAP_LIMIT(CFG.frame_len)
) u_sched_check (
    .dut_state_i        (state_q),
    .dut_active_i       (active_q),
    .dut_susp_i         (susp_q),
    .dut_started_i      (started_q),
    .dut_cpl_valid_i    (cpl_valid_q),
    .dut_cpl_partition_i(cpl_partition_q),
    .dut_deficit_i      (deficit_q),
    .dut_elig_i         (elig_q),
    .dut_round_i        (round_q),
    .dut_round_start_i  (round_start),
    .dut_pick_i         (pick_q),
    .dut_charge_frames_valid_i(charge_frames_valid_q),
    .dut_charge_frames_partition_i(charge_frames_partition_q),
    .dut_charge_frames_i(charge_frames_q),
    .dut_charge_amount_valid_i(charge_amount_valid_q),
    .dut_charge_amount_partition_i(charge_amount_partition_q),
    .dut_charge_amount_i(charge_amount_q),
    .*
);
