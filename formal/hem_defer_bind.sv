// Binds the deferred-free checker into the allocator's queue for simulation, with a lookup in every cycle.
bind hem_alloc_deferred hem_defer_check #(
    .CFG(CFG)
) u_defer_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .lookup_i        (1'b1),
    .track_pick_i    (1'b1),
    .handover_valid_i(handover_valid_i),
    .handover_class_i(handover_class_i),
    .handover_ptr_i  (handover_ptr_i),
    .give_valid_i    (release_valid_o && release_taken_i),
    .give_class_i    (release_class_o),
    .give_ptr_i      (release_ptr_o)
);
