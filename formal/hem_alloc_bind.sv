// Binds the allocator's proof checker into it for simulation.
bind hem_alloc hem_alloc_check #(
    .CFG   (CFG),
    .LIST_W(WORD_COUNT_W)
) u_alloc_check (
    .release_i       (any_push),
    .release_class_i (rel_class_q),
    .release_ptr_i   (rel_ptr_q),
    .free_count_i    (free_q),
    .deferred_count_i(32'(stored_q) + 32'(head_valid_q) + 32'(read_inflight_q) + 32'(rel_valid_q)),
    .borrowed_i      (borrowed_q),
    .promised_i      (promised_q),
    .used_i          (u_accounts.used_q),
    .*
);
