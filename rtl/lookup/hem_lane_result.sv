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
    output rsp_t                         rsp_o,
    output hem_ecc_event_t               ecc_event_o     // lookups only
);

  localparam int unsigned VRF_IDX_W = (CFG.vrfs > 1) ? $clog2(CFG.vrfs) : 1;
  localparam int unsigned TABLE_ADDR_W = 1 + VRF_IDX_W;
  localparam int unsigned DEFAULT_W = $bits(hem_default_t);
  localparam int unsigned DEFAULT_CHECK_W = secded_check_w(DEFAULT_W);

  // DEFAULT TABLE
  // Check bits sit above the record. Maintenance uses the bubble cycle, so it
  // never meets a read here.
  logic                                 dflt_mnt_write;
  logic                                 dflt_mnt_read;
  logic                                 dflt_mnt;
  logic                                 dflt_read;
  logic [             TABLE_ADDR_W-1:0] dflt_addr;
  logic [          DEFAULT_CHECK_W-1:0] dflt_wcheck;
  logic [DEFAULT_W+DEFAULT_CHECK_W-1:0] dflt_wdata;
  logic [DEFAULT_W+DEFAULT_CHECK_W-1:0] dflt_word;

  assign dflt_mnt_write = mnt_default_i.op == MNT_WRITE;
  assign dflt_mnt_read = mnt_default_i.op == MNT_READ;
  assign dflt_mnt = dflt_mnt_write || dflt_mnt_read;
  assign dflt_read = side_valid_i || side_probe_i;
  assign dflt_addr      = dflt_mnt
      ? {mnt_default_i.family, mnt_default_i.vrf[VRF_IDX_W-1:0]}
      : {side_family_i, side_vrf_i[VRF_IDX_W-1:0]};

  hem_secded_enc #(
      .DATA_W(DEFAULT_W)
  ) u_default_encode (
      .data_i (mnt_default_i.dflt),
      .check_o(dflt_wcheck)
  );

  assign dflt_wdata = {dflt_wcheck, mnt_default_i.dflt};

  hem_ram_sp #(
      .WIDTH(DEFAULT_W + DEFAULT_CHECK_W),
      .DEPTH(2 * CFG.vrfs)
  ) u_default_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .en_i   (dflt_read || dflt_mnt),
      .write_i(dflt_mnt_write),
      .addr_i (dflt_addr),
      .wdata_i(dflt_wdata),
      .rdata_o(dflt_word)
  );

  // DEFAULT CORRECTION
  hem_default_t                       dflt_rdata;
  hem_ecc_e                           dflt_ecc;
  logic         [DEFAULT_CHECK_W-1:0] dflt_syndrome;
  logic                               dflt_vrf_ok;

  hem_secded_dec #(
      .DATA_W(DEFAULT_W)
  ) u_default_decode (
      .data_i    (dflt_word[DEFAULT_W-1:0]),
      .check_i   (dflt_word[DEFAULT_W+DEFAULT_CHECK_W-1:DEFAULT_W]),
      .data_o    (dflt_rdata),
      .ecc_o     (dflt_ecc),
      .syndrome_o(dflt_syndrome)
  );

  assign dflt_vrf_ok = 32'(pipe_i.vrf) < CFG.vrfs;

  // MAINTENANCE READ
  // The bubble that carries the read leaves the last stage in the next cycle,
  // so the tap takes its wave from the record.
  logic mnt_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_read_q <= 1'b0;
    end else begin
      mnt_read_q <= dflt_mnt_read;
    end
  end

  logic [TAG_W-1:0] side_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_tag_q <= '0;
    end else begin
      side_tag_q <= side_tag_i;
    end
  end

  // PROBE RESPONSE
  // A sibling probe leaves its key's path above the leaves, so its answer
  // means nothing and none is given.
  assign probe_rsp_o = '{
          valid: pipe_i.probe && !pipe_i.sibling,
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
      merge_error_q <= pipe_i.error
          || (pipe_i.valid && dflt_vrf_ok && dflt_ecc == ECC_UNCORRECTABLE);
      merge_ovf_hit_q <= pipe_i.valid && (pipe_i.family == FAM_V6) && ovf_result_i.hit;
      merge_ovf_len_q <= ovf_result_i.len;
      merge_ovf_nh_q <= ovf_result_i.next_hop;
      merge_cand_valid_q <= pipe_i.cand_valid;
      merge_cand_q <= pipe_i.cand;
      merge_dflt_q <= (pipe_i.valid || pipe_i.probe) && dflt_vrf_ok ? dflt_rdata : '0;
    end
  end

  // The default tap leaves with the probe response, straight from the
  // decoder, so the engine has every tap of a wave by the wave's last cycle.
  logic tap_probe;

  assign tap_probe = pipe_i.probe && dflt_vrf_ok;

  assign tap_default_o = '{
          valid: pipe_i.probe || mnt_read_q,
          wave: pipe_i.wave,
          ecc: tap_probe || mnt_read_q ? dflt_ecc : ECC_CLEAN,
          dflt: tap_probe || mnt_read_q ? dflt_rdata : '0
      };

  // ECC EVENT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_event_o <= '0;
    end else begin
      ecc_event_o <= '{
          valid: pipe_i.valid && dflt_vrf_ok && dflt_ecc != ECC_CLEAN,
          ecc: dflt_ecc,
          source: ECC_SRC_DEFAULT,
          word: PTR_W'({pipe_i.family, pipe_i.vrf[VRF_IDX_W-1:0]}),
          granule: '0,
          syndrome: secded_log_syndrome(SECDED_SYND_W'(dflt_syndrome), DEFAULT_CHECK_W)
      };
    end
  end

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

  assert property (@(posedge clk) disable iff (!rst_n) !(dflt_mnt && dflt_read))
  else $error("result: default table maintenance while a lookup reads it");

  assert property (@(posedge clk) disable iff (!rst_n) mnt_read_q |-> !pipe_i.valid)
  else $error("result: default maintenance read tap meets a lookup");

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
