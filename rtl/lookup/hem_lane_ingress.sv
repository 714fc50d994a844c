// Lane ingress: accept, key formation, root table and the first pipeline record.
module hem_lane_ingress
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter type req_t = hem_req_t,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic           [SLOT_W-1:0] slot_i,
    input  logic                        init_done_i,
    input  logic                        req_valid_i,
    output logic                        req_ready_o,
    input  req_t                        req_i,
    input  hem_probe_t                  probe_i,
    // VRF bits above the configured VRF count do not address the table.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hem_mnt_root_t               mnt_root_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hem_tap_root_t               tap_root_o,
    output hem_ovf_query_t              ovf_query_o,
    output hem_pipe_t                   pipe_o,
    output logic           [ TAG_W-1:0] tag_o,
    output hem_ecc_event_t              ecc_event_o   // lookups only
);

  localparam int unsigned VRF_IDX_W = (CFG.vrfs > 1) ? $clog2(CFG.vrfs) : 1;
  localparam int unsigned TABLE_ADDR_W = 1 + VRF_IDX_W;
  localparam int unsigned ROOT_W = $bits(hem_root_t);
  localparam int unsigned ROOT_CHECK_W = secded_check_w(ROOT_W);

  // ACCEPT
  // Ready depends on registered inputs only. Slot 0 is left to the bubble,
  // which may carry a probe.
  logic accept;
  logic take_probe;

  assign req_ready_o = init_done_i && (slot_i != '0);
  assign accept      = req_valid_i && req_ready_o;
  assign take_probe  = (slot_i == '0) && probe_i.valid;

  logic                 acc_valid_q;
  logic                 acc_probe_q;
  logic                 acc_sibling_q;
  logic [    TAG_W-1:0] acc_tag_q;
  logic [    VRF_W-1:0] acc_vrf_q;
  logic                 acc_family_q;
  logic [    KEY_W-1:0] acc_key_q;
  logic [   CODE_W-1:0] acc_code_q;
  logic [WAVE_ID_W-1:0] acc_wave_q;

  // The bubble keeps its wave id whether or not it carries a probe, so that
  // maintenance reads along it can be told apart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q   <= 1'b0;
      acc_probe_q   <= 1'b0;
      acc_sibling_q <= 1'b0;
      acc_wave_q    <= '0;
    end else begin
      acc_valid_q   <= accept;
      acc_probe_q   <= take_probe;
      acc_sibling_q <= take_probe && probe_i.sibling;
      if (slot_i == '0) begin
        acc_wave_q <= probe_i.wave;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      acc_tag_q    <= req_i.tag;
      acc_vrf_q    <= req_i.vrf;
      acc_family_q <= req_i.family;
      acc_key_q    <= req_i.key;
      acc_code_q   <= '1;
    end else if (take_probe) begin
      acc_tag_q    <= '0;
      acc_vrf_q    <= probe_i.vrf;
      acc_family_q <= probe_i.family;
      acc_key_q    <= probe_i.key;
      acc_code_q   <= probe_i.code;
    end
  end

  // OVERFLOW QUERY
  assign ovf_query_o = '{
          valid: acc_valid_q && (acc_family_q == FAM_V6),
          vrf: acc_vrf_q,
          key: acc_key_q
      };

  // TREE KEY
  logic [ADDR_W-1:0] tree_key;

  assign tree_key = acc_family_q ? ADDR_W'(acc_key_q[KEY_W-1-:CFG.key_w6])
      : ADDR_W'(acc_key_q[CFG.key_w4-1:0]);

  // ROOT TABLE
  // The table is addressed {family, vrf} and holds the check bits above the
  // record. Maintenance uses the bubble cycle, so it never meets a read here.
  logic                           root_mnt_write;
  logic                           root_mnt_read;
  logic                           root_mnt;
  logic                           root_read;
  logic [       TABLE_ADDR_W-1:0] root_addr;
  logic [       ROOT_CHECK_W-1:0] root_wcheck;
  logic [ROOT_W+ROOT_CHECK_W-1:0] root_wdata;
  logic [ROOT_W+ROOT_CHECK_W-1:0] root_word;

  assign root_mnt_write = mnt_root_i.op == MNT_WRITE;
  assign root_mnt_read = mnt_root_i.op == MNT_READ;
  assign root_mnt = root_mnt_write || root_mnt_read;
  assign root_read = acc_valid_q || acc_probe_q;
  assign root_addr      = root_mnt ? {mnt_root_i.family, mnt_root_i.vrf[VRF_IDX_W-1:0]}
      : {acc_family_q, acc_vrf_q[VRF_IDX_W-1:0]};

  hem_secded_enc #(
      .DATA_W(ROOT_W)
  ) u_root_encode (
      .data_i (mnt_root_i.root),
      .check_o(root_wcheck)
  );

  assign root_wdata = {root_wcheck, mnt_root_i.root};

  hem_ram_sp #(
      .WIDTH(ROOT_W + ROOT_CHECK_W),
      .DEPTH(2 * CFG.vrfs)
  ) u_root_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .en_i   (root_read || root_mnt),
      .write_i(root_mnt_write),
      .addr_i (root_addr),
      .wdata_i(root_wdata),
      .rdata_o(root_word)
  );

  // ROOT CORRECTION
  hem_root_t                    root_rdata;
  hem_ecc_e                     root_ecc;
  logic      [ROOT_CHECK_W-1:0] root_syndrome;

  hem_secded_dec #(
      .DATA_W(ROOT_W)
  ) u_root_decode (
      .data_i    (root_word[ROOT_W-1:0]),
      .check_i   (root_word[ROOT_W+ROOT_CHECK_W-1:ROOT_W]),
      .data_o    (root_rdata),
      .ecc_o     (root_ecc),
      .syndrome_o(root_syndrome)
  );

  // ROOT WAIT
  logic                 wait_valid_q;
  logic                 wait_probe_q;
  logic                 wait_sibling_q;
  logic [    TAG_W-1:0] wait_tag_q;
  logic [    VRF_W-1:0] wait_vrf_q;
  logic                 wait_family_q;
  logic [   ADDR_W-1:0] wait_key_q;
  logic [   CODE_W-1:0] wait_code_q;
  logic [WAVE_ID_W-1:0] wait_wave_q;
  logic                 wait_mnt_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q    <= 1'b0;
      wait_probe_q    <= 1'b0;
      wait_sibling_q  <= 1'b0;
      wait_wave_q     <= '0;
      wait_mnt_read_q <= 1'b0;
    end else begin
      wait_valid_q    <= acc_valid_q;
      wait_probe_q    <= acc_probe_q;
      wait_sibling_q  <= acc_sibling_q;
      wait_wave_q     <= acc_wave_q;
      wait_mnt_read_q <= root_mnt_read;
    end
  end

  always_ff @(posedge clk) begin
    if (root_read) begin
      wait_tag_q    <= acc_tag_q;
      wait_vrf_q    <= acc_vrf_q;
      wait_family_q <= acc_family_q;
      wait_key_q    <= tree_key;
      wait_code_q   <= acc_code_q;
    end
  end

  // FIRST RECORD
  // A root that names a stage without a memory of its family, or that cannot
  // be corrected, turns the record into an error.
  logic      wait_any;
  logic      root_bad;
  hem_pipe_t pipe_next;

  // A VRF beyond the table would alias onto a lower one, so it finds no root.
  logic      wait_vrf_ok;
  logic      root_valid;

  assign wait_any = wait_valid_q || wait_probe_q;
  assign wait_vrf_ok = 32'(wait_vrf_q) < CFG.vrfs;
  assign root_valid = root_rdata.valid && wait_vrf_ok && root_ecc != ECC_UNCORRECTABLE;
  assign root_bad = (root_valid && !has_memory(
      CFG, wait_family_q, 32'(root_rdata.stage)
  )) || (wait_vrf_ok && root_ecc == ECC_UNCORRECTABLE);

  always_comb begin
    pipe_next = '0;
    pipe_next.wave = wait_wave_q;
    if (wait_any) begin
      pipe_next.valid      = wait_valid_q;
      pipe_next.probe      = wait_probe_q;
      pipe_next.sibling    = wait_sibling_q;
      pipe_next.vrf        = wait_vrf_q;
      pipe_next.family     = wait_family_q;
      pipe_next.key        = wait_key_q;
      pipe_next.code       = wait_code_q;
      pipe_next.root_valid = root_valid;
      pipe_next.root_stage = root_rdata.stage;
      pipe_next.ptr        = root_rdata.ptr;
      pipe_next.error      = root_bad;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_o      <= '0;
      tag_o       <= '0;
      tap_root_o  <= '0;
      ecc_event_o <= '0;
    end else begin
      pipe_o <= pipe_next;
      tag_o <= wait_any ? wait_tag_q : '0;
      tap_root_o <= '{
          valid: wait_probe_q || wait_mnt_read_q,
          wave: wait_wave_q,
          ecc: wait_probe_q || wait_mnt_read_q ? root_ecc : ECC_CLEAN,
          root: wait_probe_q || wait_mnt_read_q ? root_rdata : '0
      };
      ecc_event_o <= '{
          valid: wait_valid_q && wait_vrf_ok && root_ecc != ECC_CLEAN,
          ecc: root_ecc,
          source: ECC_SRC_ROOT,
          word: PTR_W'({wait_family_q, wait_vrf_q[VRF_IDX_W-1:0]}),
          granule: '0,
          syndrome: secded_log_syndrome(SECDED_SYND_W'(root_syndrome), ROOT_CHECK_W)
      };
    end
  end


  // TESTBENCH VIEW
  // Every written root record at {family, vrf}, read by the testbench's
  // structural checks through the hierarchy.
`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  hem_root_t root_mirror[2**TABLE_ADDR_W];
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (root_mnt_write) begin
      root_mirror[root_addr] <= mnt_root_i.root;
    end
  end
`endif

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !(accept && take_probe))
  else $error("ingress: request accepted in the probe slot");

  assert property (@(posedge clk) disable iff (!rst_n) !init_done_i || slot_i == '0 |-> !req_ready_o)
  else $error("ingress: ready in slot 0 or before init done");

  assert property (@(posedge clk) disable iff (!rst_n) req_valid_i |-> !$isunknown(req_i))
  else $error("ingress: unknown request fields");

  assert property (@(posedge clk) disable iff (!rst_n) !(root_mnt && root_read))
  else $error("ingress: root table maintenance while a lookup reads it");

  assert property (@(posedge clk) disable iff (!rst_n) wait_sibling_q |-> wait_probe_q)
  else $error("ingress: sibling flag without a probe");

  assert property (@(posedge clk) disable iff (!rst_n) !(wait_mnt_read_q && wait_probe_q))
  else $error("ingress: maintenance read and probe share the root tap");

  assert property (@(posedge clk) disable iff (!rst_n) wait_any |-> !$isunknown(root_rdata))
  else $error("ingress: unknown root record read");
`endif

endmodule
