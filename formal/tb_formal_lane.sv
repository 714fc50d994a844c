// Proof harness of one lookup lane with free requests, probes and maintenance.
module tb_formal_lane
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_PROOF,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          init_done_i,
    input logic                                          req_valid_i,
    input hem_req_t                                      req_i,
    input hem_probe_t                                    probe_i,
    input hem_mnt_root_t                                 mnt_root_i,
    input hem_mnt_default_t                              mnt_default_i,
    input hem_mnt_node_t    [           1:0][MAX_STAGES-1:0] mnt_node_i,
    input hem_ovf_result_t                               ovf_result_i,
    input logic                                          ctr_valid_i,
    input logic             [     VRF_W-1:0]             ctr_vrf_i,
    input logic                                          ctr_clear_i
);

  // Memory contents, maintenance and the overflow result are left free:
  // the rules proved here must hold whatever the lane reads.
  logic [SLOT_W-1:0] slot;
  logic req_ready_o;
  logic rsp_valid_o;
  hem_rsp_t rsp_o;

  hem_frame #(
      .CFG(CFG)
  ) u_frame (
      .clk   (clk),
      .rst_n (rst_n),
      .slot_o(slot)
  );

  // verilator lint_off PINCONNECTEMPTY
  hem_lane #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_i       (slot),
      .init_done_i  (init_done_i),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_i        (req_i),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_o        (rsp_o),
      .probe_i      (probe_i),
      .probe_rsp_o  (),
      .mnt_root_i   (mnt_root_i),
      .tap_root_o   (),
      .mnt_default_i(mnt_default_i),
      .tap_default_o(),
      .mnt_node_i   (mnt_node_i),
      .tap_node_o   (),
      .ovf_query_o  (),
      .ovf_result_i (ovf_result_i),
      .ctr_valid_i  (ctr_valid_i),
      .ctr_vrf_i    (ctr_vrf_i),
      .ctr_clear_i  (ctr_clear_i),
      .ctr_done_o   (),
      .ctr_hit_o    (),
      .ctr_miss_o   (),
      .ctr_error_o  (),
      .ecc_event_o  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  hem_lane_check #(
      .CFG(CFG)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot_i     (slot),
      .init_done_i(init_done_i),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .req_tag_i  (req_i.tag),
      .rsp_valid_o(rsp_valid_o),
      .rsp_tag_i  (rsp_o.tag)
  );

  // RESET
  // The proof starts from this register's initial value, which holds the
  // reset for the first cycle only.
  // verilator lint_off PROCASSINIT
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end
  // verilator lint_on PROCASSINIT

  // ENVIRONMENT
  // Init done rises once after reset and stays high.
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
    end
  end

  always_comb begin
    assume (rst_n == started_q);
    assume (!init_done_q || init_done_i);
  end

endmodule
