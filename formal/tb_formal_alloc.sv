// Proof harness of the node allocator with free admissions, pops and frees.
module tb_formal_alloc
  import hem_pkg::*;
  import hem_proof_pkg::*;
#(
    parameter hem_cfg_t CFG = alloc_proof_cfg(),
    localparam int unsigned C = NUM_CLASSES
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       adm_valid_i,
    input hem_adm_req_t               adm_i,
    input logic                       adm_release_i,
    input logic                       pop_valid_i,
    input logic         [CLASS_W-1:0] pop_class_i,
    input logic                       free_valid_i,
    input hem_free_t                  free_i
);

  // Account registers are left at their reset values, which admit every
  // partition to the whole class. Their rule has its own unit test.

  // Admissions ask for words of these classes only: the first IPv6 class,
  // which has a maintenance reserve, and the overflow class, which has none.
  // Every class has its own copy of the list logic, so the others add state
  // and no new behaviour.
  localparam logic [C-1:0] ACTIVE = C'(1) | (C'(1) << CLASS_OVF);

  logic init_done_o;
  logic adm_done_o;
  hem_adm_rsp_t adm_rsp_o;
  logic pop_done_o;
  logic [PTR_W-1:0] pop_ptr_o;
  logic free_ready_o;
  logic acct_write_done_o;
  logic acct_write_refused_o;
  logic [16:0] acct_reservation_o;
  logic [16:0] acct_cap_o;
  logic [16:0] acct_used_o;
  logic [16:0] class_free_o;
  logic [16:0] class_deferred_o;

  hem_alloc #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done_o  (init_done_o),
      .adm_valid_i  (adm_valid_i),
      .adm_i        (adm_i),
      .adm_done_o   (adm_done_o),
      .adm_rsp_o    (adm_rsp_o),
      .adm_release_i(adm_release_i),
      .pop_valid_i  (pop_valid_i),
      .pop_class_i  (pop_class_i),
      .pop_done_o   (pop_done_o),
      .pop_ptr_o    (pop_ptr_o),
      .free_valid_i (free_valid_i),
      .free_ready_o (free_ready_o),
      .free_i       (free_i),
      .acct_partition_i('0),
      .acct_class_i('0),
      .acct_write_valid_i(1'b0),
      .acct_write_cap_i(1'b0),
      .acct_write_value_i('0),
      .acct_write_done_o(acct_write_done_o),
      .acct_write_refused_o(acct_write_refused_o),
      .acct_reservation_o(acct_reservation_o),
      .acct_cap_o(acct_cap_o),
      .acct_used_o(acct_used_o),
      .class_free_o(class_free_o),
      .class_deferred_o(class_deferred_o)
  );

  logic [31:0] free_count[C];
  logic [31:0] deferred_count;
  logic [C-1:0][31:0] promised;

  always_comb begin
    for (int unsigned c = 0; c < C; c++) begin
      free_count[c] = 32'(u_dut.free_q[c]);
      promised[c]   = 32'(u_dut.promised_q[c]);
    end
    deferred_count = 32'(u_dut.stored_q) + 32'(u_dut.head_valid_q) + 32'(u_dut.read_inflight_q)
        + 32'(u_dut.rel_valid_q);
  end

  hem_alloc_check #(
      .CFG(CFG)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_o     (init_done_o),
      .adm_valid_i     (adm_valid_i),
      .adm_i           (adm_i),
      .adm_done_o      (adm_done_o),
      .adm_rsp_o       (adm_rsp_o),
      .adm_release_i   (adm_release_i),
      .pop_valid_i     (pop_valid_i),
      .pop_class_i     (pop_class_i),
      .pop_done_o      (pop_done_o),
      .pop_ptr_o       (pop_ptr_o),
      .free_valid_i    (free_valid_i),
      .free_ready_o    (free_ready_o),
      .free_i          (free_i),
      .release_i       (u_dut.any_push),
      .release_class_i (u_dut.rel_class_q),
      .release_ptr_i   (u_dut.rel_ptr_q),
      .free_count_i    (free_count),
      .deferred_count_i(deferred_count),
      .borrowed_i      (u_dut.borrowed_q),
      .promised_i      (promised)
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
  always_comb begin
    assume (rst_n == started_q);
    assume (u_check.rule_adm);
    for (int unsigned c = 0; c < C; c++) begin
      assume (ACTIVE[c] || adm_i.count[c] == '0);
    end
    assume (u_check.rule_pop);
    assume (u_check.rule_free);
  end

endmodule
