// Lane result: default table, merge with the overflow match and response register.
module hem_lane_result
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter type rsp_t = hem_rsp_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // default read cycle, VRF bits above the table index unused
    input  logic                         side_valid_i,
    input  logic                         side_probe_i,
    input  logic                         side_family_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [VRF_W-1:0] side_vrf_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [TAG_W-1:0] side_tag_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hem_mnt_default_t             mnt_default_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // merge cycle, search fields of the record unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  hem_pipe_t                    pipe_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hem_ovf_result_t              ovf_result_i,
    output hem_probe_rsp_t               probe_rsp_o,
    output hem_tap_default_t             tap_default_o,
    output logic                         rsp_valid_o,
    output rsp_t                         rsp_o
);

  localparam int unsigned VRF_IDX_W = (CFG.vrfs > 1) ? $clog2(CFG.vrfs) : 1;
  localparam int unsigned TABLE_ADDR_W = 1 + VRF_IDX_W;
  localparam int unsigned DEFAULT_W = $bits(hem_default_t);

  // DEFAULT TABLE
  logic                            dflt_mnt_write;
  logic                            dflt_read;
  logic         [TABLE_ADDR_W-1:0] dflt_addr;
  hem_default_t                    dflt_rdata;

  assign dflt_mnt_write = mnt_default_i.op == MNT_WRITE;
  assign dflt_read = side_valid_i || side_probe_i;
  assign dflt_addr      = dflt_mnt_write
      ? {mnt_default_i.family, mnt_default_i.vrf[VRF_IDX_W-1:0]}
      : {side_family_i, side_vrf_i[VRF_IDX_W-1:0]};

  hem_ram_sp #(
      .WIDTH(DEFAULT_W),
      .DEPTH(2 * CFG.vrfs)
  ) u_default_table (
      .clk    (clk),
      .en_i   (dflt_read || dflt_mnt_write),
      .write_i(dflt_mnt_write),
      .addr_i (dflt_addr),
      .wdata_i(mnt_default_i.dflt),
      .rdata_o(dflt_rdata)
  );

  logic [TAG_W-1:0] side_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_tag_q <= '0;
    end else begin
      side_tag_q <= side_tag_i;
    end
  end

  // PROBE RESPONSE
  assign probe_rsp_o = '{
          valid: pipe_i.probe,
          wave: pipe_i.wave,
          root_valid: pipe_i.root_valid,
          cand_valid: pipe_i.cand_valid,
          cand: pipe_i.cand,
          error: pipe_i.error
      };

  // MERGE REGISTER
  // Only IPv6 lookups can match in the overflow table.
  logic                     merge_valid_q;
  logic         [TAG_W-1:0] merge_tag_q;
  logic                     merge_error_q;
  logic                     merge_ovf_hit_q;
  logic         [LEN_W-1:0] merge_ovf_len_q;
  logic         [ NH_W-1:0] merge_ovf_nh_q;
  logic                     merge_cand_valid_q;
  hem_value_t               merge_cand_q;
  hem_default_t             merge_dflt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_q      <= 1'b0;
      merge_tag_q        <= '0;
      merge_error_q      <= 1'b0;
      merge_ovf_hit_q    <= 1'b0;
      merge_ovf_len_q    <= '0;
      merge_ovf_nh_q     <= '0;
      merge_cand_valid_q <= 1'b0;
      merge_cand_q       <= '0;
      merge_dflt_q       <= '0;
    end else begin
      merge_valid_q <= pipe_i.valid;
      merge_tag_q <= side_tag_q;
      merge_error_q <= pipe_i.error;
      merge_ovf_hit_q <= pipe_i.valid && (pipe_i.family == FAM_V6) && ovf_result_i.hit;
      merge_ovf_len_q <= ovf_result_i.len;
      merge_ovf_nh_q <= ovf_result_i.next_hop;
      merge_cand_valid_q <= pipe_i.cand_valid;
      merge_cand_q <= pipe_i.cand;
      merge_dflt_q       <= (pipe_i.valid || pipe_i.probe) && 32'(pipe_i.vrf) < CFG.vrfs
          ? dflt_rdata : '0;
    end
  end

  // The default tap leaves with the probe response, straight from the RAM, so
  // the engine has every tap of a wave by the wave's last cycle.
  assign tap_default_o = '{
          valid: pipe_i.probe,
          wave: pipe_i.wave,
          ecc: ECC_CLEAN,
          dflt: pipe_i.probe && 32'(pipe_i.vrf) < CFG.vrfs ? dflt_rdata : '0
      };

  // STATUS
  logic                        decide_valid;
  hem_rsp_status_e             decide_status;
  logic            [LEN_W-1:0] decide_len;
  logic            [ NH_W-1:0] decide_nh;

  assign decide_valid = merge_valid_q;

  always_comb begin
    decide_status = RSP_MISS;
    decide_len    = '0;
    decide_nh     = '0;
    if (merge_error_q) begin
      decide_status = RSP_ERROR;
    end else if (merge_ovf_hit_q) begin
      decide_status = RSP_HIT;
      decide_len    = merge_ovf_len_q;
      decide_nh     = merge_ovf_nh_q;
    end else if (merge_cand_valid_q && merge_cand_q.len != '0) begin
      decide_status = RSP_HIT;
      decide_len    = LEN_W'(merge_cand_q.len);
      decide_nh     = merge_cand_q.next_hop;
    end else if (merge_dflt_q.valid) begin
      decide_status = RSP_DEFAULT;
      decide_nh     = merge_dflt_q.next_hop;
    end
  end

  // RESPONSE
  // Two registers after the decision keep the latency at lookup_latency().
  logic status_valid_q;
  rsp_t status_rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_valid_q <= 1'b0;
      status_rsp_q   <= '0;
      rsp_valid_o    <= 1'b0;
      rsp_o          <= '0;
    end else begin
      status_valid_q <= decide_valid;
      status_rsp_q   <= '0;
      if (decide_valid) begin
        status_rsp_q.tag      <= merge_tag_q;
        status_rsp_q.status   <= decide_status;
        status_rsp_q.length   <= decide_len;
        status_rsp_q.next_hop <= decide_nh;
      end
      rsp_valid_o <= status_valid_q;
      rsp_o       <= status_valid_q ? status_rsp_q : '0;
    end
  end


  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  logic             side_valid_q;
  logic             side_probe_q;
  logic             side_family_q;
  logic [VRF_W-1:0] side_vrf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q  <= 1'b0;
      side_probe_q  <= 1'b0;
      side_family_q <= 1'b0;
      side_vrf_q    <= '0;
    end else begin
      side_valid_q  <= side_valid_i;
      side_probe_q  <= side_probe_i;
      side_family_q <= side_family_i;
      side_vrf_q    <= side_vrf_i;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(dflt_mnt_write && dflt_read))
  else $error("result: default table write while a lookup reads it");

  assert property (@(posedge clk) disable iff (!rst_n) mnt_default_i.op != MNT_READ)
  else $error("result: maintenance read of the default table is not supported");

  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_i.valid == side_valid_q && pipe_i.probe == side_probe_q)
  else $error("result: side record out of step with the pipeline");

  assert property (@(posedge clk) disable iff (!rst_n) pipe_i.valid || pipe_i.probe
                   |-> pipe_i.family == side_family_q && pipe_i.vrf == side_vrf_q)
  else $error("result: side record names another VRF than the pipeline");

  assert property (@(posedge clk) disable iff (!rst_n) pipe_i.valid |-> !$isunknown(dflt_rdata))
  else $error("result: unknown default entry read");

  assert property (@(posedge clk) disable iff (!rst_n)
                   pipe_i.valid && pipe_i.family == FAM_V6 |-> !$isunknown(
      ovf_result_i.hit
  ))
  else $error("result: unknown overflow result");

  assert property (@(posedge clk) disable iff (!rst_n) merge_ovf_hit_q && !merge_error_q
                   |-> merge_ovf_len_q > LEN_W'(CFG.key_w6))
  else $error("result: overflow hit of length %0d inside the tree range", merge_ovf_len_q);
`endif

endmodule
