// Register file on the AXI4-Lite subordinate port.
module hem_host_regs
  import hem_pkg::*;
  import hem_host_regs_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    // The package also declares an ADDR_W (tree endpoint width). The top
    // sets this parameter by name, so it keeps its name.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned ADDR_W = 16,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned ACCT_W = ALLOC_WORD_W,
    localparam int unsigned P = CFG.partitions,
    localparam int unsigned CTR_W = CFG.counter_w
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             s_axil_awvalid,
    output logic                                             s_axil_awready,
    input  logic             [     ADDR_W-1:0]               s_axil_awaddr,
    input  logic             [            2:0]               s_axil_awprot,
    input  logic                                             s_axil_wvalid,
    output logic                                             s_axil_wready,
    input  logic             [           31:0]               s_axil_wdata,
    input  logic             [            3:0]               s_axil_wstrb,
    output logic                                             s_axil_bvalid,
    input  logic                                             s_axil_bready,
    output logic             [            1:0]               s_axil_bresp,
    input  logic                                             s_axil_arvalid,
    output logic                                             s_axil_arready,
    input  logic             [     ADDR_W-1:0]               s_axil_araddr,
    input  logic             [            2:0]               s_axil_arprot,
    output logic                                             s_axil_rvalid,
    input  logic                                             s_axil_rready,
    output logic             [           31:0]               s_axil_rdata,
    output logic             [            1:0]               s_axil_rresp,
    input  logic                                             init_done_i,
    output hem_ring_cfg_t    [          P-1:0]               ring_cfg_o,
    output logic             [          P-1:0]               ring_restart_o,
    input  hem_ring_status_t [          P-1:0]               ring_status_i,
    output logic             [          P-1:0][WEIGHT_W-1:0] weight_o,
    output logic             [   WEIGHT_W-1:0]               max_weight_o,
    output hem_map_req_t                                     map_wr_o,
    input  hem_map_rsp_t                                     map_wr_i,
    output hem_map_req_t                                     map_rd_o,
    input  hem_map_rsp_t                                     map_rd_i,
    output logic                                             scrub_enable_o,
    output logic                                             scrub_clear_o,
    input  logic             [           31:0]               scrub_corrected_i,
    input  logic             [           31:0]               scrub_uncorrectable_i,
    input  logic             [           31:0]               scrub_lost_i,
    input  logic             [           31:0]               scrub_dropped_i,
    input  logic             [           31:0]               scrub_passes_i,
    input  logic             [           31:0]               scrub_pass_frames_i,
    input  logic             [           31:0]               scrub_log_i,
    input  logic                                             scrub_event_i,
    output logic                                             ctr_valid_o,
    output logic             [      VRF_W-1:0]               ctr_vrf_o,
    output logic                                             ctr_clear_o,
    input  logic             [            1:0]               ctr_done_i,
    input  logic             [            1:0][   CTR_W-1:0] ctr_hit_i,
    input  logic             [            1:0][   CTR_W-1:0] ctr_miss_i,
    input  logic             [            1:0][   CTR_W-1:0] ctr_error_i,
    // lookup-path ECC
    input  hem_ecc_log_t                                     ecc_log_i,
    input  logic             [ECC_COUNT_W-1:0]               ecc_corrected_i,
    input  logic             [ECC_COUNT_W-1:0]               ecc_uncorrectable_i,
    input  logic                                             ecc_error_event_i,
    output logic                                             ecc_log_clear_o,
    output logic                                             ecc_corrected_clear_o,
    output logic                                             ecc_uncorrectable_clear_o,
    output logic             [      VRF_W-1:0]               fault_select_o,
    input  logic                                             fault_selected_i,
    input  logic             [        VRF_W:0]               fault_count_i,
    input  hem_vrf_use_t                                     fault_event_i,
    output hem_vrf_use_t                                     fault_clear_o,
    output logic             [            7:0]               scrub_period_o,
    output logic             [    CHUNK_W-1:0]               walk_chunk_o,
    output logic             [     PART_W-1:0]               acct_partition_o,
    output logic             [    CLASS_W-1:0]               acct_class_o,
    output logic                                             acct_write_valid_o,
    output logic                                             acct_write_cap_o,
    output logic             [     ACCT_W-1:0]               acct_write_value_o,
    input  logic                                             acct_write_done_i,
    input  logic                                             acct_write_refused_i,
    input  logic             [     ACCT_W-1:0]               acct_reservation_i,
    input  logic             [     ACCT_W-1:0]               acct_cap_i,
    input  logic             [     ACCT_W-1:0]               acct_used_i,
    input  logic             [     ACCT_W-1:0]               class_free_i,
    input  logic             [     ACCT_W-1:0]               class_deferred_i,
    output logic                                             irq_o
);

  // ADDRESS DECODE
  localparam int unsigned PART_IDX_W = (P > 1) ? $clog2(P) : 1;
  localparam int unsigned PART_BLOCK_W = ADDR_W - PART_OFF_W;
  localparam logic [PART_BLOCK_W-1:0] PART_BLOCK_FIRST = PART_BLOCK_W'(4);  // 0x100 / 0x40
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct packed {
    logic                    global_hit;
    logic                    part_hit;
    logic [PART_IDX_W-1:0]   part;
    logic [GLOBAL_OFF_W-1:0] global_offset;
    logic [PART_OFF_W-1:0]   part_offset;
  } decode_t;

  function automatic decode_t decode(logic [ADDR_W-1:2] addr);
    decode_t                    result;
    logic    [PART_BLOCK_W-1:0] block;
    block = addr[ADDR_W-1:PART_OFF_W];
    result.global_hit = (addr[ADDR_W-1:GLOBAL_OFF_W] == '0);
    result.part_hit = (block >= PART_BLOCK_FIRST) && (block < PART_BLOCK_FIRST + PART_BLOCK_W'(P));
    result.part = result.part_hit ? PART_IDX_W'(block - PART_BLOCK_FIRST) : '0;
    result.global_offset = {addr[GLOBAL_OFF_W-1:2], 2'b00};
    result.part_offset = {addr[PART_OFF_W-1:2], 2'b00};
    return result;
  endfunction

  // PORT OPEN
  logic open_q;

  hem_port_open u_open (
      .clk   (clk),
      .rst_n (rst_n),
      .open_o(open_q)
  );

  // WRITE CHANNELS
  logic                      aw_held_q;
  logic         [ADDR_W-1:0] aw_addr_q;
  logic                      w_held_q;
  logic         [WORD_W-1:0] w_data_q;
  logic         [       3:0] w_strb_q;
  logic                      bvalid_q;
  hem_map_req_t              map_wr_q;
  logic                      write_go;
  logic                      write_done;
  decode_t                   write_decode;
  logic                      map_write;
  logic         [ VRF_W-1:0] map_vrf;
  logic                      ctr_write;
  logic                      ctr_answer;
  logic                      acct_write;
  logic                      acct_answer;
  logic                      global_write;
  logic                      part_write;

  assign s_axil_awready = open_q && !aw_held_q;
  assign s_axil_wready = open_q && !w_held_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = RESP_OKAY;

  assign write_decode = decode(aw_addr_q[ADDR_W-1:2]);
  assign write_go = aw_held_q && w_held_q && !bvalid_q && !map_wr_q.valid && !ctr_valid_o
      && !acct_write_valid_o;
  assign map_write    = write_decode.global_hit && write_decode.global_offset == REG_MAP_PARTITION
      && w_strb_q[0];
  assign acct_write   = write_decode.global_hit && (write_decode.global_offset == REG_ACCT_RESERVATION
      || write_decode.global_offset == REG_ACCT_CAP);
  assign ctr_write = write_decode.global_hit && write_decode.global_offset == REG_CTR_CTRL
      && w_strb_q[0] && (w_data_q[0] || w_data_q[1]);
  assign global_write = write_go && !map_write && !ctr_write && !acct_write
      && write_decode.global_hit;
  assign part_write = write_go && !map_write && write_decode.part_hit;
  assign write_done = bvalid_q && s_axil_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      bvalid_q  <= 1'b0;
      map_wr_q  <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr;
      end else if (write_done) begin
        aw_held_q <= 1'b0;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end else if (write_done) begin
        w_held_q <= 1'b0;
      end

      // The response to a map write waits for the map's answer.
      if (write_go && map_write) begin
        map_wr_q.valid     <= 1'b1;
        map_wr_q.vrf       <= map_vrf;
        map_wr_q.partition <= w_data_q[PART_W-1:0];
      end else if (map_wr_q.valid && map_wr_i.valid) begin
        map_wr_q.valid <= 1'b0;
      end

      if ((write_go && !map_write && !ctr_write && !acct_write) || (map_wr_q.valid && map_wr_i.valid)
          || acct_answer || ctr_answer) begin
        bvalid_q <= 1'b1;
      end else if (write_done) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign map_wr_o = map_wr_q;

  // READ CHANNEL
  logic                      rvalid_q;
  logic         [WORD_W-1:0] rdata_q;
  hem_map_req_t              map_rd_q;
  logic                      read_take;
  logic                      map_read;
  decode_t                   read_decode;
  logic         [WORD_W-1:0] read_value;
  logic         [WORD_W-1:0] status_read_value;
  logic         [WORD_W-1:0] acct_read_value;
  logic         [WORD_W-1:0] maint_read_value;
  logic         [WORD_W-1:0] part_read_value;

  assign s_axil_arready = open_q && !rvalid_q && !map_rd_q.valid;
  assign s_axil_rvalid  = rvalid_q;
  assign s_axil_rdata   = rdata_q;
  assign s_axil_rresp   = RESP_OKAY;

  assign read_take   = s_axil_arvalid && s_axil_arready;
  assign read_decode = decode(s_axil_araddr[ADDR_W-1:2]);
  assign map_read    = read_decode.global_hit && read_decode.global_offset == REG_MAP_PARTITION;

  // Each register block reads zero outside its own offsets.
  always_comb begin
    read_value = '0;
    if (read_decode.global_hit) begin
      read_value = status_read_value | acct_read_value | maint_read_value;
    end else if (read_decode.part_hit) begin
      read_value = part_read_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
      map_rd_q <= '0;
    end else begin
      if (read_take && map_read) begin
        map_rd_q.valid     <= 1'b1;
        map_rd_q.vrf       <= map_vrf;
        map_rd_q.partition <= '0;
      end else if (map_rd_q.valid && map_rd_i.valid) begin
        map_rd_q.valid <= 1'b0;
      end

      if (read_take && !map_read) begin
        rvalid_q <= 1'b1;
        rdata_q  <= read_value;
      end else if (map_rd_q.valid && map_rd_i.valid) begin
        rvalid_q <= 1'b1;
        rdata_q  <= WORD_W'(map_rd_i.partition);
      end else if (rvalid_q && s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign map_rd_o = map_rd_q;

  // INTERRUPT, STATUS, MAP AND ECC REGISTERS
  hem_host_status_regs #(
      .CFG(CFG)
  ) u_status (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .write_i                  (global_write),
      .write_offset_i           (write_decode.global_offset),
      .wdata_i                  (w_data_q),
      .wstrb_i                  (w_strb_q),
      .read_offset_i            (read_decode.global_offset),
      .read_value_o             (status_read_value),
      .init_done_i              (init_done_i),
      .ring_status_i            (ring_status_i),
      .max_weight_o             (max_weight_o),
      .scrub_period_o           (scrub_period_o),
      .scrub_event_i            (scrub_event_i),
      .map_vrf_o                (map_vrf),
      .map_request_i            (map_wr_q.valid),
      .map_wr_i                 (map_wr_i),
      .acct_answer_i            (acct_answer),
      .acct_write_refused_i     (acct_write_refused_i),
      .ecc_log_i                (ecc_log_i),
      .ecc_corrected_i          (ecc_corrected_i),
      .ecc_uncorrectable_i      (ecc_uncorrectable_i),
      .ecc_error_event_i        (ecc_error_event_i),
      .ecc_log_clear_o          (ecc_log_clear_o),
      .ecc_corrected_clear_o    (ecc_corrected_clear_o),
      .ecc_uncorrectable_clear_o(ecc_uncorrectable_clear_o),
      .fault_select_o           (fault_select_o),
      .fault_selected_i         (fault_selected_i),
      .fault_count_i            (fault_count_i),
      .fault_event_i            (fault_event_i),
      .fault_clear_o            (fault_clear_o),
      .irq_o                    (irq_o)
  );

  // ACCOUNT REGISTERS
  hem_host_acct_regs #(
      .ACCT_W(ACCT_W)
  ) u_acct (
      .clk                 (clk),
      .rst_n               (rst_n),
      .write_i             (global_write),
      .request_i           (write_go && acct_write),
      .write_offset_i      (write_decode.global_offset),
      .wdata_i             (w_data_q),
      .wstrb_i             (w_strb_q),
      .read_offset_i       (read_decode.global_offset),
      .read_value_o        (acct_read_value),
      .answer_o            (acct_answer),
      .acct_partition_o    (acct_partition_o),
      .acct_class_o        (acct_class_o),
      .acct_write_valid_o  (acct_write_valid_o),
      .acct_write_cap_o    (acct_write_cap_o),
      .acct_write_value_o  (acct_write_value_o),
      .acct_write_done_i   (acct_write_done_i),
      .acct_write_refused_i(acct_write_refused_i),
      .acct_reservation_i  (acct_reservation_i),
      .acct_cap_i          (acct_cap_i),
      .acct_used_i         (acct_used_i),
      .class_free_i        (class_free_i),
      .class_deferred_i    (class_deferred_i)
  );

  // SCRUBBER, COUNTER AND WALK REGISTERS
  hem_host_maint_regs #(
      .CFG(CFG)
  ) u_maint (
      .clk                  (clk),
      .rst_n                (rst_n),
      .write_i              (global_write),
      .ctr_request_i        (write_go && ctr_write),
      .write_offset_i       (write_decode.global_offset),
      .wdata_i              (w_data_q),
      .wstrb_i              (w_strb_q),
      .read_offset_i        (read_decode.global_offset),
      .read_value_o         (maint_read_value),
      .scrub_enable_o       (scrub_enable_o),
      .scrub_clear_o        (scrub_clear_o),
      .scrub_corrected_i    (scrub_corrected_i),
      .scrub_uncorrectable_i(scrub_uncorrectable_i),
      .scrub_lost_i         (scrub_lost_i),
      .scrub_dropped_i      (scrub_dropped_i),
      .scrub_passes_i       (scrub_passes_i),
      .scrub_pass_frames_i  (scrub_pass_frames_i),
      .scrub_log_i          (scrub_log_i),
      .ctr_valid_o          (ctr_valid_o),
      .ctr_vrf_o            (ctr_vrf_o),
      .ctr_clear_o          (ctr_clear_o),
      .ctr_answer_o         (ctr_answer),
      .ctr_done_i           (ctr_done_i),
      .ctr_hit_i            (ctr_hit_i),
      .ctr_miss_i           (ctr_miss_i),
      .ctr_error_i          (ctr_error_i),
      .walk_chunk_o         (walk_chunk_o)
  );

  // PARTITION REGISTERS
  hem_host_part_regs #(
      .CFG(CFG)
  ) u_part (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_i       (part_write),
      .write_part_i  (write_decode.part),
      .write_offset_i(write_decode.part_offset),
      .wdata_i       (w_data_q),
      .wstrb_i       (w_strb_q),
      .read_part_i   (read_decode.part),
      .read_offset_i (read_decode.part_offset),
      .read_value_o  (part_read_value),
      .ring_cfg_o    (ring_cfg_o),
      .ring_restart_o(ring_restart_o),
      .ring_status_i (ring_status_i),
      .weight_o      (weight_o)
  );

  // Protection bits are accepted and ignored.
  logic unused_ok;
  assign unused_ok = ^{
    s_axil_awprot,
    s_axil_arprot,
    aw_addr_q[1:0],
    s_axil_araddr[1:0],
    map_rd_i.ok,
    map_rd_i.faulted
  };

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid)
  else $error("hem_host_regs: bvalid dropped before bready");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ))
  else $error("hem_host_regs: read data changed before rready");

  assert property (@(posedge clk) disable iff (!rst_n)
      map_wr_o.valid && !map_wr_i.valid |=> map_wr_o.valid && $stable(
      map_wr_o
  ))
  else $error("hem_host_regs: map write request not held");

  assert property (@(posedge clk) disable iff (!rst_n)
      map_rd_o.valid && !map_rd_i.valid |=> map_rd_o.valid && $stable(
      map_rd_o
  ))
  else $error("hem_host_regs: map read request not held");

  assert property (@(posedge clk) disable iff (!rst_n) map_wr_i.valid |-> map_wr_o.valid)
  else $error("hem_host_regs: map write answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) map_rd_i.valid |-> map_rd_o.valid)
  else $error("hem_host_regs: map read answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) map_wr_o.valid |-> !s_axil_bvalid)
  else $error("hem_host_regs: write response before the map answer");

  assert property (@(posedge clk) disable iff (!rst_n) acct_write_valid_o |-> !s_axil_bvalid)
  else $error("hem_host_regs: write response before the account answer");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rvalid_q, map_rd_q.valid}))
  else $error("hem_host_regs: read channel holds two accesses");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
