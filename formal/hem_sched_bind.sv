// Binds the scheduler's proof checker into it for simulation.
bind hem_sched hem_sched_check #(
    .CFG      (CFG),
    .GAP_LIMIT(CFG.frame_len)
) u_sched_check (.*);
