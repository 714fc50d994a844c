// Binds the lane's proof checker into it for simulation.
bind hem_lane hem_lane_check #(
    .CFG(CFG)
) u_lane_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot_i     (slot_i),
    .init_done_i(init_done_i),
    .req_valid_i(req_valid_i),
    .req_ready_o(req_ready_o),
    .req_tag_i  (req_i.tag),
    .rsp_valid_o(rsp_valid_o),
    .rsp_tag_i  (rsp_o.tag)
);
