// Node allocator: free lists per class, admission and deferred free.
module hem_alloc
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               init_done_o,
    input  logic               adm_valid_i,
    input  hem_adm_req_t       adm_i,
    output logic               adm_done_o,
    output hem_adm_rsp_t       adm_rsp_o,
    input  logic               adm_release_i,
    input  logic               pop_valid_i,
    input  logic [CLASS_W-1:0] pop_class_i,
    output logic               pop_done_o,
    output logic [PTR_W-1:0]   pop_ptr_o,
    input  logic               free_valid_i,
    input  hem_free_t          free_i
);
endmodule
