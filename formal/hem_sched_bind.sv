// Binds the scheduler's proof checker into it for simulation.
bind hem_sched hem_sched_check #(.CFG(CFG)) u_sched_check (.*);
