// Unit testbench of the register file, ring engine and command queues.
module tb;
  import hem_pkg::*;

  localparam hem_cfg_t CFG = HEM_CFG_REDUCED;
  localparam int unsigned P = CFG.partitions;
  localparam int unsigned ID_W = 4;
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned CLK_HALF = 5;
  localparam int unsigned TIMEOUT_CYCLES = 200000;  // a passing run takes about 52,000

  // REGISTER MAP
  localparam logic [15:0] R_ID = 16'h000;
  localparam logic [15:0] R_VRFS = 16'h004;
  localparam logic [15:0] R_PARTITIONS = 16'h008;
  localparam logic [15:0] R_STATUS = 16'h00C;
  localparam logic [15:0] R_IRQ_STATUS = 16'h010;
  localparam logic [15:0] R_IRQ_ENABLE = 16'h014;
  localparam logic [15:0] R_MAX_WEIGHT = 16'h018;
  localparam logic [15:0] R_SCRUB_PERIOD = 16'h01C;
  localparam logic [15:0] R_MAP_VRF = 16'h020;
  localparam logic [15:0] R_MAP_PARTITION = 16'h024;
  localparam logic [15:0] R_MAP_STATUS = 16'h028;
  localparam logic [15:0] R_RING_STOPPED = 16'h02C;
  localparam logic [15:0] R_ECC_LOG_STATUS = 16'h060;
  localparam logic [15:0] R_ECC_LOG_WORD = 16'h064;
  localparam logic [15:0] R_ECC_LOG_SYNDROME = 16'h068;
  localparam logic [15:0] R_ECC_CORRECTED = 16'h06C;
  localparam logic [15:0] R_ECC_UNCORRECTABLE = 16'h070;
  localparam logic [15:0] R_FAULT_VRF = 16'h074;
  localparam logic [15:0] R_FAULT_STATUS = 16'h078;
  localparam logic [15:0] R_FAULT_LAST = 16'h07C;

  localparam logic [15:0] R_CMD_BASE_LO = 16'h00;
  localparam logic [15:0] R_CMD_BASE_HI = 16'h04;
  localparam logic [15:0] R_CMD_SIZE = 16'h08;
  localparam logic [15:0] R_CMD_PROD = 16'h0C;
  localparam logic [15:0] R_CMD_CONS = 16'h10;
  localparam logic [15:0] R_CPL_BASE_LO = 16'h14;
  localparam logic [15:0] R_CPL_BASE_HI = 16'h18;
  localparam logic [15:0] R_CPL_SIZE = 16'h1C;
  localparam logic [15:0] R_CPL_PROD = 16'h20;
  localparam logic [15:0] R_CPL_CONS = 16'h24;
  localparam logic [15:0] R_WEIGHT = 16'h28;
  localparam logic [15:0] R_CTRL = 16'h2C;
  localparam logic [15:0] R_PSTATUS = 16'h30;

  localparam logic [31:0] IRQ_CPL = 32'h1;
  localparam logic [31:0] IRQ_RING_ERROR = 32'h2;
  localparam logic [31:0] IRQ_MAP_REFUSED = 32'h4;
  localparam logic [31:0] IRQ_ECC = 32'h8;
  localparam logic [31:0] IRQ_FAULT = 32'h40;

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  function automatic logic [15:0] preg(int unsigned p, logic [15:0] offset);
    return 16'h100 + 16'(p) * 16'h40 + offset;
  endfunction

  function automatic logic [63:0] cmd_base(int unsigned p);
    return 64'h0000_0001_0000_0000 + 64'(p) * 64'h0010_0000;
  endfunction

  function automatic logic [63:0] cpl_base(int unsigned p);
    return 64'h0000_0002_0000_0000 + 64'(p) * 64'h0010_0000;
  endfunction

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic init_done;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = !clk;
  end

  // RESULTS
  int unsigned     passed;
  int unsigned     failed;
  longint unsigned bresp_time;
  int unsigned     held_violations;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  // DUT SIGNALS
  logic                                                    s_axil_awvalid;
  logic                                                    s_axil_awready;
  logic             [AXIL_ADDR_W-1:0]                      s_axil_awaddr;
  logic                                                    s_axil_wvalid;
  logic                                                    s_axil_wready;
  logic             [           31:0]                      s_axil_wdata;
  logic             [            3:0]                      s_axil_wstrb;
  logic                                                    s_axil_bvalid;
  logic                                                    s_axil_bready;
  logic             [            1:0]                      s_axil_bresp;
  logic                                                    s_axil_arvalid;
  logic                                                    s_axil_arready;
  logic             [AXIL_ADDR_W-1:0]                      s_axil_araddr;
  logic                                                    s_axil_rvalid;
  logic                                                    s_axil_rready;
  logic             [           31:0]                      s_axil_rdata;
  logic             [            1:0]                      s_axil_rresp;

  logic                                                    m_axi_awvalid;
  logic                                                    m_axi_awready;
  logic             [       ID_W-1:0]                      m_axi_awid;
  logic             [           63:0]                      m_axi_awaddr;
  logic             [            7:0]                      m_axi_awlen;
  logic             [            2:0]                      m_axi_awsize;
  logic             [            1:0]                      m_axi_awburst;
  logic             [            3:0]                      m_axi_awcache;
  logic             [            2:0]                      m_axi_awprot;
  logic                                                    m_axi_wvalid;
  logic                                                    m_axi_wready;
  logic             [          127:0]                      m_axi_wdata;
  logic             [           15:0]                      m_axi_wstrb;
  logic                                                    m_axi_wlast;
  logic                                                    m_axi_bvalid;
  logic                                                    m_axi_bready;
  logic             [       ID_W-1:0]                      m_axi_bid;
  logic             [            1:0]                      m_axi_bresp;
  logic                                                    m_axi_arvalid;
  logic                                                    m_axi_arready;
  logic             [       ID_W-1:0]                      m_axi_arid;
  logic             [           63:0]                      m_axi_araddr;
  logic             [            7:0]                      m_axi_arlen;
  logic             [            2:0]                      m_axi_arsize;
  logic             [            1:0]                      m_axi_arburst;
  logic             [            3:0]                      m_axi_arcache;
  logic             [            2:0]                      m_axi_arprot;
  logic                                                    m_axi_rvalid;
  logic                                                    m_axi_rready;
  logic             [       ID_W-1:0]                      m_axi_rid;
  logic             [          127:0]                      m_axi_rdata;
  logic             [            1:0]                      m_axi_rresp;
  logic                                                    m_axi_rlast;
  logic                                                    irq;

  hem_ring_cfg_t    [          P-1:0]                      ring_cfg;
  logic             [          P-1:0]                      ring_restart;
  hem_ring_status_t [          P-1:0]                      ring_status;
  logic             [          P-1:0][       WEIGHT_W-1:0] weight;
  logic             [   WEIGHT_W-1:0]                      max_weight;
  hem_map_req_t                                            map_wr;
  hem_map_rsp_t                                            map_wr_rsp;
  hem_map_req_t                                            map_rd;
  hem_map_rsp_t                                            map_rd_rsp;
  logic             [          P-1:0]                      queue_push;
  hem_cmd_t                                                queue_push_cmd;
  logic             [          P-1:0][$clog2(CFG.queue_depth+1)-1:0] queue_count;
  logic             [          P-1:0]                      queue_valid;
  hem_cmd_t         [          P-1:0]                      queue_head;
  logic             [          P-1:0]                      queue_pop;
  hem_vrf_use_t     [          P-1:0][CFG.queue_depth-1:0] queue_vrf;
  logic                                                    cpl_valid;
  logic                                                    cpl_ready;
  hem_cpl_req_t                                            cpl;
  logic             [          P-1:0][     RING_IDX_W-1:0] cpl_free;

  // ECC SIDE
  // Values the error log, the counts and the VRF map would give, driven by
  // the ECC register test. The clear pulses are counted.
  hem_ecc_log_t           ecc_log = '0;
  logic [ECC_COUNT_W-1:0] ecc_corrected = '0;
  logic [ECC_COUNT_W-1:0] ecc_uncorrectable = '0;
  logic                   ecc_error_event = 1'b0;
  logic                   ecc_log_clear;
  logic                   ecc_corrected_clear;
  logic                   ecc_uncorrectable_clear;
  logic [VRF_W-1:0]       fault_select;
  logic                   fault_selected = 1'b0;
  logic [VRF_W:0]         fault_count = '0;
  hem_vrf_use_t           fault_event = '0;
  hem_vrf_use_t           fault_clear;
  int unsigned            log_clears = 0;
  int unsigned            corrected_clears = 0;
  int unsigned            uncorrectable_clears = 0;
  int unsigned            fault_clears = 0;
  logic [VRF_W-1:0]       fault_clear_vrf;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ecc_log_clear === 1'b1) log_clears++;
      if (ecc_corrected_clear === 1'b1) corrected_clears++;
      if (ecc_uncorrectable_clear === 1'b1) uncorrectable_clears++;
      if (fault_clear.valid === 1'b1) begin
        fault_clears++;
        fault_clear_vrf = fault_clear.vrf;
      end
    end
  end

  // MAINTENANCE AND ACCOUNT SIDE
  // The scrubber, both lanes' counters and the allocator's account port, as
  // the register test drives and answers them.
  localparam int unsigned CTR_W = CFG.counter_w;
  localparam int unsigned ACCT_W = 17;

  logic                              scrub_enable;
  logic                              scrub_clear;
  int unsigned                       scrub_clears = 0;
  logic                              ctr_valid;
  logic              [   VRF_W-1:0]  ctr_vrf;
  logic                              ctr_clear;
  logic              [         1:0]  ctr_done = '0;
  logic              [1:0][CTR_W-1:0] ctr_hit = '0;
  logic              [1:0][CTR_W-1:0] ctr_miss = '0;
  logic              [1:0][CTR_W-1:0] ctr_error = '0;
  logic              [ CHUNK_W-1:0]  walk_chunk;
  logic              [  PART_W-1:0]  acct_partition;
  logic              [ CLASS_W-1:0]  acct_class;
  logic                              acct_write_valid;
  logic                              acct_write_cap;
  logic              [  ACCT_W-1:0]  acct_write_value;
  logic                              acct_write_done = 1'b0;
  logic                              acct_write_refused = 1'b0;
  logic              [  ACCT_W-1:0]  acct_reservation = '0;
  logic              [  ACCT_W-1:0]  acct_cap = '0;
  logic              [  ACCT_W-1:0]  acct_used = '0;
  logic              [  ACCT_W-1:0]  class_free = '0;
  logic              [  ACCT_W-1:0]  class_deferred = '0;

  always @(posedge clk) begin
    if (rst_n && scrub_clear === 1'b1) scrub_clears++;
  end

  // DUT
  hem_host_regs #(
      .CFG   (CFG),
      .ADDR_W(AXIL_ADDR_W)
  ) u_host_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .init_done_i   (init_done),
      .ring_cfg_o    (ring_cfg),
      .ring_restart_o(ring_restart),
      .ring_status_i (ring_status),
      .weight_o      (weight),
      .max_weight_o  (max_weight),
      .map_wr_o      (map_wr),
      .map_wr_i      (map_wr_rsp),
      .map_rd_o      (map_rd),
      .map_rd_i      (map_rd_rsp),
      .ecc_log_i     (ecc_log),
      .ecc_corrected_i(ecc_corrected),
      .ecc_uncorrectable_i(ecc_uncorrectable),
      .ecc_error_event_i(ecc_error_event),
      .ecc_log_clear_o(ecc_log_clear),
      .ecc_corrected_clear_o(ecc_corrected_clear),
      .ecc_uncorrectable_clear_o(ecc_uncorrectable_clear),
      .fault_select_o(fault_select),
      .fault_selected_i(fault_selected),
      .fault_count_i (fault_count),
      .fault_event_i (fault_event),
      .fault_clear_o (fault_clear),
      .scrub_enable_o(scrub_enable),
      .scrub_clear_o (scrub_clear),
      .scrub_corrected_i('0),
      .scrub_uncorrectable_i('0),
      .scrub_lost_i  ('0),
      .scrub_dropped_i('0),
      .scrub_passes_i('0),
      .scrub_pass_frames_i('0),
      .scrub_log_i   ('0),
      .scrub_event_i (1'b0),
      .ctr_valid_o   (ctr_valid),
      .ctr_vrf_o     (ctr_vrf),
      .ctr_clear_o   (ctr_clear),
      .ctr_done_i    (ctr_done),
      .ctr_hit_i     (ctr_hit),
      .ctr_miss_i    (ctr_miss),
      .ctr_error_i   (ctr_error),
      .scrub_period_o(),
      .walk_chunk_o  (walk_chunk),
      .acct_partition_o(acct_partition),
      .acct_class_o  (acct_class),
      .acct_write_valid_o(acct_write_valid),
      .acct_write_cap_o(acct_write_cap),
      .acct_write_value_o(acct_write_value),
      .acct_write_done_i(acct_write_done),
      .acct_write_refused_i(acct_write_refused),
      .acct_reservation_i(acct_reservation),
      .acct_cap_i    (acct_cap),
      .acct_used_i   (acct_used),
      .class_free_i  (class_free),
      .class_deferred_i(class_deferred),
      .irq_o         (irq)
  );

  hem_ring_engine #(
      .CFG (CFG),
      .ID_W(ID_W)
  ) u_ring_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .init_done_i   (init_done),
      .ring_cfg_i    (ring_cfg),
      .ring_restart_i(ring_restart),
      .ring_status_o (ring_status),
      .queue_push_o  (queue_push),
      .queue_cmd_o   (queue_push_cmd),
      .queue_count_i (queue_count),
      .cpl_valid_i   (cpl_valid),
      .cpl_ready_o   (cpl_ready),
      .cpl_i         (cpl),
      .cpl_free_o    (cpl_free)
  );

  hem_cmd_queue #(
      .CFG(CFG)
  ) u_cmd_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_i    (queue_push),
      .push_cmd_i(queue_push_cmd),
      .count_o   (queue_count),
      .valid_o   (queue_valid),
      .head_o    (queue_head),
      .pop_i     (queue_pop),
      .vrf_use_o (queue_vrf)
  );

  // QUEUE CONTENTS
  // Every queued command shows its VRF on the queue's VRF use port, so the
  // VRFs shown per partition must be those of the commands pushed and not
  // yet popped.
  hem_cmd_t    queued          [P][$];
  int unsigned vrf_use_errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < P; p++) queued[p].delete();
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        if (queue_pop[p] && queued[p].size() > 0) void'(queued[p].pop_front());
        if (queue_push[p]) queued[p].push_back(queue_push_cmd);
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned p = 0; p < P; p++) begin
        int shown[int];
        int wanted[int];
        for (int i = 0; i < queued[p].size(); i++) wanted[int'(queued[p][i].vrf)]++;
        for (int unsigned slot = 0; slot < CFG.queue_depth; slot++) begin
          if (queue_vrf[p][slot].valid) shown[int'(queue_vrf[p][slot].vrf)]++;
        end
        if (shown != wanted) begin
          vrf_use_errors++;
          if (vrf_use_errors < 5) begin
            $display("FAIL at %0t: partition %0d queue shows VRFs %p, holds %p", $time, p, shown,
                     wanted);
          end
        end
      end
    end
  end

  // ROUND-ROBIN ARBITER
  // An arbiter of the ring engine alone, against the round-robin rule: the
  // grant goes to the first requester after the last grant taken.
  logic [3:0] arb_req = '0;
  logic       arb_take = 1'b0;
  logic       arb_valid;
  logic [1:0] arb_index;
  logic [3:0] arb_grant;

  hem_rr_arb #(
      .N(4)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req_i  (arb_req),
      .take_i (arb_take),
      .valid_o(arb_valid),
      .index_o(arb_index),
      .grant_o(arb_grant)
  );

  // RESET SYNCHRONIZER
  // The reset is asserted at once and released on the second rising edge of
  // the clock after the reset input rises.
  logic        sync_rst_n;
  int unsigned release_edges;
  int unsigned reset_sync_errors;

  hem_reset_sync u_reset_sync (
      .clk   (clk),
      .rst_ni(rst_n),
      .rst_no(sync_rst_n)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_edges <= 0;
    else if (release_edges < 2) release_edges <= release_edges + 1;
  end

  // Sampled just after the falling edge, where the test drives the reset.
  always @(negedge clk) begin
    #1;
    if ($time > 1 && sync_rst_n !== (rst_n && release_edges >= 2)) begin
      reset_sync_errors++;
      if (reset_sync_errors < 5) begin
        $display("FAIL at %0t: synchronized reset %b, %0d edges after the reset input rose", $time,
                 sync_rst_n, release_edges);
      end
    end
  end

  // SOFTWARE VIEW
  // Per partition: what software submitted, what the scheduler model popped
  // and what completions software still expects.
  logic            [RING_LOG2_W-1:0] sw_cmd_size      [       P];
  logic            [RING_LOG2_W-1:0] sw_cpl_size      [       P];
  int unsigned                       sw_cmd_prod      [       P];
  int unsigned                       sw_cmd_cons      [       P];
  int unsigned                       sw_cpl_cons      [       P];
  bit                                sw_phase         [       P];
  int unsigned                       sw_seq           [       P];
  hem_cmd_t                          exp_cmd          [       P] [$];
  hem_cpl_req_t                      exp_cpl          [       P] [$];
  int unsigned                       fetched          [       P];
  int unsigned                       completed        [       P];
  int unsigned                       accepted         [       P];
  int unsigned                       written          [       P];
  int unsigned                       consumed         [       P];
  int unsigned                       aw_to            [       P];
  int unsigned                       claim_violations;

  // SCHEDULER STATE
  // Pops a queue only while the partition has completion credit, holds each
  // command for a random time and returns completions in partition order.
  int unsigned                       started          [       P];
  hem_cpl_req_t                      running          [       P] [$];
  longint unsigned                   running_until    [       P] [$];
  int unsigned                       pop_percent;
  int unsigned                       max_exec;
  int unsigned                       fixed_exec;  // when not 0, every command runs this long
  bit                                serial_exec;  // one command at a time per partition
  bit                                pop_hold         [       P];
  bit                                credit_ignore;  // pops without completion credit
  int unsigned                       cpl_refused;
  int unsigned                       cpl_pick;

  // MAP MODEL
  // Answers map accesses after a random delay. A VRF marked busy refuses.
  logic            [     PART_W-1:0] map_model        [CFG.vrfs];
  bit                                map_busy         [CFG.vrfs];
  int unsigned                       map_wr_delay;
  int unsigned                       map_rd_delay;
  longint unsigned                   map_answer_time;
  int unsigned                       map_answers;

  always @(posedge clk) begin
    if (!rst_n) begin
      map_wr_rsp   <= '0;
      map_rd_rsp   <= '0;
      map_wr_delay <= 0;
      map_rd_delay <= 0;
    end else begin
      map_wr_rsp <= '0;
      if (map_wr.valid && !map_wr_rsp.valid) begin
        if (map_wr_delay == 0) begin
          map_wr_rsp.valid <= 1'b1;
          map_wr_rsp.ok    <= !map_busy[int'(map_wr.vrf)];
          if (!map_busy[int'(map_wr.vrf)]) map_model[int'(map_wr.vrf)] <= map_wr.partition;
          map_wr_delay    <= $urandom_range(0, 12);
          map_answer_time <= $time;
          map_answers     <= map_answers + 1;
        end else begin
          map_wr_delay <= map_wr_delay - 1;
        end
      end

      map_rd_rsp <= '0;
      if (map_rd.valid && !map_rd_rsp.valid) begin
        if (map_rd_delay == 0) begin
          map_rd_rsp.valid     <= 1'b1;
          map_rd_rsp.ok        <= 1'b1;
          map_rd_rsp.partition <= map_model[int'(map_rd.vrf)];
          map_rd_delay         <= $urandom_range(0, 8);
        end else begin
          map_rd_delay <= map_rd_delay - 1;
        end
      end
    end
  end

  // AXI4 MEMORY
  // Sparse 16-byte words. Each burst is answered after a random latency.
  // Read beats of different IDs interleave in random order, and write
  // responses of different IDs return in random order; one ID keeps its
  // order. Error responses are injected per word address. A write burst in
  // error still stores its beats outside the failing words, as a memory that
  // fails one word of a burst may.
  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned MAX_OPEN_READS = 64;

  typedef struct {
    int unsigned     id;
    logic [63:0]     addr;
    int unsigned     beats;
    longint unsigned due;
  } read_burst_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [63:0]     addr;
    int unsigned     beats;
  } write_burst_t;

  typedef struct {
    int unsigned     id;
    logic [1:0]      resp;
    longint unsigned due;
    int              part;
    int unsigned     beats;
    int unsigned     index;
  } write_answer_t;

  logic          [127:0] mem                 [logic [63:0]];
  logic          [  1:0] read_error_at       [logic [63:0]];
  logic          [  1:0] write_error_at      [logic [63:0]];
  read_burst_t           read_bursts         [$];  // every ID, each in its own order
  int unsigned           read_sent           [IDS];  // beats given of each ID's head burst
  write_burst_t          write_bursts        [$];
  logic          [127:0] write_beats         [$];
  logic                  write_lasts         [$];
  write_answer_t         write_answers       [$];
  write_answer_t         b_current;
  longint unsigned       cycle_count;
  int unsigned           most_open_reads;
  int unsigned           ready_percent;
  int unsigned           min_latency;
  int unsigned           max_latency;
  int unsigned           write_ready_percent;
  int unsigned           min_write_latency;
  int unsigned           max_write_latency;
  int unsigned           ar_count;
  int unsigned           aw_count;
  int unsigned           protocol_errors;
  int unsigned           interleaved_beats;
  int unsigned           longest_burst;
  int unsigned           longest_write;
  int                    last_beat_id;
  logic          [ 63:0] watch_read_addr;
  logic          [ 63:0] watch_write_addr;
  int unsigned           watch_writes;
  int unsigned           watch_reads;
  int                    failed_write_index  [P];
  int unsigned           failed_write_beats  [P];
  bit                    bresp_hold;  // keeps every write response back
  bit                    hold_cpl;  // the scheduler model hands over no completion

  function automatic logic [127:0] mem_read(logic [63:0] key);
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function automatic int cmd_partition_of(logic [63:0] addr);
    for (int unsigned p = 0; p < P; p++) begin
      if (addr >= cmd_base(p) && addr < cmd_base(p) + 64'h10_0000) return int'(p);
    end
    return -1;
  endfunction

  function automatic void protocol_fail(string what);
    protocol_errors++;
    if (protocol_errors < 10) $display("FAIL at %0t: %s", $time, what);
  endfunction

  // A burst lies in one ring, on the ring's partition ID, within one 4 KB
  // page, and a read takes whole commands the queue has room for.
  function automatic void check_read_request();
    int          part;
    int unsigned beats;
    int unsigned ring_bytes;
    logic [63:0] last;
    part       = cmd_partition_of(m_axi_araddr);
    beats      = int'(m_axi_arlen) + 1;
    last       = m_axi_araddr + 64'(beats * 16) - 1;
    if (m_axi_arsize != 3'd4 || m_axi_arburst != 2'b01 || m_axi_arcache != 4'd0
        || m_axi_arprot != 3'd0 || m_axi_araddr[4:0] != 5'd0 || beats % 2 != 0) begin
      protocol_fail($sformatf("bad AR attributes addr %h len %0d", m_axi_araddr, m_axi_arlen));
    end
    if (beats / 2 > CFG.queue_depth) begin
      protocol_fail($sformatf("read of %0d commands for a queue of %0d", beats / 2,
                              CFG.queue_depth));
    end
    if (m_axi_araddr[63:12] != last[63:12]) begin
      protocol_fail($sformatf("read at %h of %0d beats crosses 4 KB", m_axi_araddr, beats));
    end
    if (part < 0) begin
      protocol_fail($sformatf("read at %h outside every command ring", m_axi_araddr));
      return;
    end
    ring_bytes = 32 << sw_cmd_size[part];
    if (last >= cmd_base(part) + 64'(ring_bytes)) begin
      protocol_fail($sformatf("read at %h of %0d beats runs past the ring of %0d", m_axi_araddr,
                              beats, part));
    end
    if (int'(m_axi_arid) != part) begin
      protocol_fail($sformatf("read of partition %0d on ID %0d", part, m_axi_arid));
    end
  endfunction

  function automatic void check_write_request();
    int          part;
    int unsigned beats;
    int unsigned ring_bytes;
    logic [63:0] last;
    part  = cpl_partition_of(m_axi_awaddr);
    beats = int'(m_axi_awlen) + 1;
    last  = m_axi_awaddr + 64'(beats * 16) - 1;
    if (m_axi_awsize != 3'd4 || m_axi_awburst != 2'b01 || m_axi_awcache != 4'd0
        || m_axi_awprot != 3'd0 || m_axi_awaddr[3:0] != 4'd0) begin
      protocol_fail($sformatf("bad AW attributes addr %h len %0d", m_axi_awaddr, m_axi_awlen));
    end
    if (m_axi_awaddr[63:12] != last[63:12]) begin
      protocol_fail($sformatf("write at %h of %0d beats crosses 4 KB", m_axi_awaddr, beats));
    end
    if (part < 0) begin
      protocol_fail($sformatf("write at %h outside every completion ring", m_axi_awaddr));
      return;
    end
    ring_bytes = 16 << sw_cpl_size[part];
    if (last >= cpl_base(part) + 64'(ring_bytes)) begin
      protocol_fail($sformatf("write at %h of %0d beats runs past the ring of %0d", m_axi_awaddr,
                              beats, part));
    end
    if (int'(m_axi_awid) != part) begin
      protocol_fail($sformatf("write of partition %0d on ID %0d", part, m_axi_awid));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rdata   <= '0;
      m_axi_rresp   <= '0;
      m_axi_rlast   <= 1'b0;
      m_axi_rid     <= '0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bresp   <= '0;
      m_axi_bid     <= '0;
      for (int unsigned id = 0; id < IDS; id++) read_sent[id] = 0;
      read_bursts.delete();
      write_answers.delete();
      write_bursts.delete();
      write_beats.delete();
      write_lasts.delete();
      last_beat_id = -1;
    end else begin
      cycle_count++;

      // Read requests
      if (m_axi_arvalid && m_axi_arready) begin
        read_burst_t request;
        request.id    = int'(m_axi_arid);
        request.addr  = m_axi_araddr;
        request.beats = int'(m_axi_arlen) + 1;
        request.due   = cycle_count + 64'($urandom_range(min_latency, max_latency));
        read_bursts.push_back(request);
        ar_count++;
        if (request.beats / 2 > longest_burst) longest_burst = request.beats / 2;
        check_read_request();
      end
      // The memory accepts a bounded number of reads, as an interconnect
      // would. A block that asks without end then slows to the cap instead
      // of growing this list and the simulator's time per cycle with it.
      m_axi_arready <= read_bursts.size() < MAX_OPEN_READS
          && ($urandom_range(0, 99) < ready_percent);
      if (read_bursts.size() > most_open_reads) most_open_reads = read_bursts.size();

      // Read data, a beat of a random ID whose burst is due
      if (m_axi_rvalid && m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
      end
      if (!(m_axi_rvalid && !m_axi_rready) && $urandom_range(0, 99) < ready_percent) begin
        int due_at[$];
        bit seen_id[IDS];
        due_at.delete();
        seen_id = '{default: 1'b0};
        for (int i = 0; i < read_bursts.size(); i++) begin
          if (!seen_id[read_bursts[i].id]) begin
            seen_id[read_bursts[i].id] = 1'b1;
            if (read_bursts[i].due <= cycle_count) due_at.push_back(i);
          end
        end
        if (due_at.size() > 0) begin
          int          id;
          int          at;
          logic [63:0] key;
          read_burst_t head;
          at   = due_at[$urandom_range(0, due_at.size() - 1)];
          head = read_bursts[at];
          id   = int'(head.id);
          key  = (head.addr >> 4) + 64'(read_sent[id]);
          if (last_beat_id >= 0 && id != last_beat_id && read_sent[last_beat_id] % 2 == 1) begin
            interleaved_beats++;
          end
          last_beat_id = id;
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= ID_W'(id);
          m_axi_rdata  <= mem_read(key);
          m_axi_rresp  <= read_error_at.exists(key) ? read_error_at[key] : 2'b00;
          m_axi_rlast  <= (read_sent[id] + 1 == head.beats);
          if (watch_read_addr == (key << 4)) watch_reads++;
          read_sent[id]++;
          if (read_sent[id] == head.beats) begin
            read_sent[id] = 0;
            read_bursts.delete(at);
          end
        end
      end

      // Write address and data
      if (m_axi_awvalid && m_axi_awready) begin
        write_bursts.push_back('{id: m_axi_awid, addr: m_axi_awaddr,
                                 beats: int'(m_axi_awlen) + 1});
        if (cpl_partition_of(m_axi_awaddr) >= 0) aw_to[cpl_partition_of(m_axi_awaddr)]++;
        aw_count++;
        if (int'(m_axi_awlen) + 1 > longest_write) longest_write = int'(m_axi_awlen) + 1;
        check_write_request();
      end
      if (m_axi_wvalid && m_axi_wready) begin
        write_beats.push_back(m_axi_wdata);
        write_lasts.push_back(m_axi_wlast);
        if (m_axi_wstrb != '1) protocol_fail("W strobes not all set");
      end
      m_axi_awready <= ($urandom_range(0, 99) < write_ready_percent);
      m_axi_wready  <= ($urandom_range(0, 99) < write_ready_percent);

      while (write_bursts.size() > 0 && write_beats.size() >= write_bursts[0].beats) begin
        write_burst_t  burst;
        write_answer_t answer;
        burst        = write_bursts.pop_front();
        answer.id    = int'(burst.id);
        answer.resp  = 2'b00;
        answer.due   = cycle_count + 64'($urandom_range(min_write_latency, max_write_latency));
        answer.part  = cpl_partition_of(burst.addr);
        answer.beats = burst.beats;
        answer.index = (answer.part >= 0) ? int'((burst.addr - cpl_base(answer.part)) >> 4) : 0;
        for (int unsigned b = 0; b < burst.beats; b++) begin
          logic [ 63:0] key;
          logic [127:0] data;
          bit           last;
          key  = (burst.addr >> 4) + 64'(b);
          data = write_beats.pop_front();
          last = write_lasts.pop_front();
          if (last != (b + 1 == burst.beats)) protocol_fail("WLAST not on the last beat only");
          check_completion_slot(key << 4, data);
          if (watch_write_addr == (key << 4)) watch_writes++;
          if (write_error_at.exists(key)) begin
            answer.resp = write_error_at[key];
          end else begin
            mem[key] = data;
          end
        end
        write_answers.push_back(answer);
      end

      // Write responses, a random ID whose answer is due
      if (m_axi_bvalid && m_axi_bready) begin
        if (b_current.part >= 0) begin
          if (b_current.resp == 2'b00) written[b_current.part] += b_current.beats;
          else begin
            failed_write_index[b_current.part] = int'(b_current.index);
            failed_write_beats[b_current.part] = b_current.beats;
          end
        end
        m_axi_bvalid <= 1'b0;
      end
      if (!(m_axi_bvalid && !m_axi_bready) && !bresp_hold) begin
        int due_at[$];
        bit seen_id[IDS];
        due_at.delete();
        seen_id = '{default: 1'b0};
        for (int i = 0; i < write_answers.size(); i++) begin
          if (!seen_id[write_answers[i].id]) begin
            seen_id[write_answers[i].id] = 1'b1;
            if (write_answers[i].due <= cycle_count) due_at.push_back(i);
          end
        end
        if (due_at.size() > 0) begin
          int at;
          at = due_at[$urandom_range(0, due_at.size() - 1)];
          b_current = write_answers[at];
          write_answers.delete(at);
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= ID_W'(b_current.id);
          m_axi_bresp  <= b_current.resp;
        end
      end
    end
  end

  // COMPLETION SLOT CHECK
  function automatic int cpl_partition_of(logic [63:0] addr);
    for (int unsigned p = 0; p < P; p++) begin
      if (addr >= cpl_base(p) && addr < cpl_base(p) + 64'h10_0000) return int'(p);
    end
    return -1;
  endfunction

  // Completions taken from the scheduler and not yet written must fit in the
  // free places of their ring.
  always @(posedge clk) begin
    if (rst_n) begin
      if (cpl_valid && cpl_ready) accepted[int'(cpl.partition)]++;
      for (int unsigned p = 0; p < P; p++) begin
        int unsigned size;
        size = 1 << sw_cpl_size[p];
        if (accepted[p] - written[p] + written[p] - consumed[p] > size - 1) begin
          claim_violations++;
          if (claim_violations < 5) begin
            $display("FAIL at %0t: partition %0d holds %0d completions for %0d free places", $time,
                     p, accepted[p] - written[p], size - 1 - (written[p] - consumed[p]));
          end
        end
      end
    end
  end

  // A completion slot written by the block must be free in software's view,
  // unless the block writes again what the slot already holds after an
  // error response on a burst that partly landed.
  function automatic void check_completion_slot(logic [63:0] addr, logic [127:0] data);
    for (int unsigned p = 0; p < P; p++) begin
      int unsigned size;
      size = 1 << sw_cpl_size[p];
      if (addr >= cpl_base(p) && addr < cpl_base(p) + 64'(size * 16)) begin
        int unsigned index;
        int unsigned ahead;
        index = int'((addr - cpl_base(p)) >> 4);
        ahead = (index + size - sw_cpl_cons[p]) % size;
        if (ahead >= size - 1 && mem_read(addr >> 4) != data) begin
          protocol_fail($sformatf("partition %0d completion written over unread slot %0d", p,
                                  index));
        end
      end
    end
  endfunction

  function automatic hem_cmd_t make_cmd(int unsigned p);
    hem_cmd_t command;
    command          = '0;
    command.prefix   = {$urandom, $urandom, $urandom, $urandom};
    command.next_hop = NH_W'($urandom);
    command.vrf      = VRF_W'($urandom_range(0, CFG.vrfs - 1));
    command.len      = LEN_W'($urandom_range(0, 32));
    command.family   = 1'($urandom);
    command.opcode   = ($urandom_range(0, 1) != 0) ? OP_INSERT : OP_DELETE;
    command.cookie   = {8'(p), 24'(sw_seq[p]), $urandom};
    sw_seq[p]++;
    return command;
  endfunction

  // SCHEDULER MODEL
  always @(posedge clk) begin
    if (!rst_n) begin
      queue_pop <= '0;
      cpl_valid <= 1'b0;
      cpl       <= '0;
      for (int unsigned p = 0; p < P; p++) begin
        started[p] = 0;
        running[p].delete();
        running_until[p].delete();
      end
    end else begin
      // Pop decisions use this cycle's credit and count before any update.
      for (int unsigned p = 0; p < P; p++) begin
        if (queue_pop[p]) begin
          hem_cpl_req_t request;
          fetched[p]++;
          if (exp_cmd[p].size() == 0) begin
            protocol_errors++;
            $display("FAIL at %0t: partition %0d popped a command never submitted", $time, p);
          end else begin
            hem_cmd_t expected;
            expected = exp_cmd[p].pop_front();
            if (queue_head[p] != expected) begin
              protocol_errors++;
              $display("FAIL at %0t: partition %0d command %h, expected %h", $time, p,
                       queue_head[p].cookie, expected.cookie);
            end
          end
          request.partition = PART_W'(p);
          request.cookie    = queue_head[p].cookie;
          request.status    = hem_status_e'(32'(queue_head[p].cookie[3:0]) % 10);
          running[p].push_back(request);
          running_until[p].push_back($time + 64'(CLK_HALF * 2 * ((fixed_exec != 0) ? 64'(fixed_exec) :
                                                                  64'($urandom_range(0, max_exec)))));
        end
      end

      for (int unsigned p = 0; p < P; p++) begin
        bit pop_now;
        pop_now = !queue_pop[p] && queue_valid[p]
            && (credit_ignore || started[p] < 32'(cpl_free[p])) && !pop_hold[p]
            && !(serial_exec && started[p] != 0)
            && $urandom_range(0, 99) < pop_percent;
        queue_pop[p] <= pop_now;
        if (pop_now) started[p]++;
      end

      if (cpl_valid && !cpl_ready) begin
        cpl_refused++;
      end
      if (cpl_valid && cpl_ready) begin
        started[int'(cpl.partition)]--;
        void'(running[int'(cpl.partition)].pop_front());
        void'(running_until[int'(cpl.partition)].pop_front());
        cpl_valid <= 1'b0;
      end
      if (!cpl_valid || cpl_ready) begin
        bit found;
        found = 1'b0;
        for (int unsigned step = 0; step < P && !found; step++) begin
          int unsigned p;
          p = (cpl_pick + step) % P;
          if (running[p].size() > 0 && running_until[p][0] <= $time && !hold_cpl) begin
            found = 1'b1;
            cpl_valid <= 1'b1;
            cpl       <= running[p][0];
            cpl_pick = p + 1;
          end
        end
      end
    end
  end

  // AXI4-LITE MASTER
  // Driven on the falling edge, so every handshake is seen on the next rising
  // edge without a race against the block.
  logic axil_busy;

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF, input int order = -1);
    int aw_delay;
    int w_delay;
    if (order < 0) order = $urandom_range(0, 2);
    aw_delay = (order == 1) ? $urandom_range(1, 4) : 0;
    w_delay  = (order == 2) ? $urandom_range(1, 4) : 0;
    while (axil_busy) @(negedge clk);
    axil_busy = 1'b1;
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        s_axil_awvalid = 1'b1;
        s_axil_awaddr  = addr;
        #1;
        while (!s_axil_awready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        s_axil_awvalid = 1'b0;
      end
      begin
        repeat (w_delay) @(negedge clk);
        s_axil_wvalid = 1'b1;
        s_axil_wdata  = data;
        s_axil_wstrb  = strb;
        #1;
        while (!s_axil_wready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        s_axil_wvalid = 1'b0;
      end
    join
    s_axil_bready = ($urandom_range(0, 1) != 0);
    while (!(s_axil_bvalid && s_axil_bready)) begin
      @(negedge clk);
      s_axil_bready = ($urandom_range(0, 2) != 0);
    end
    check(s_axil_bresp == 2'b00, $sformatf("write %h response OKAY", addr));
    @(negedge clk);
    s_axil_bready = 1'b0;
    axil_busy = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data);
    while (axil_busy) @(negedge clk);
    axil_busy = 1'b1;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = addr;
    #1;
    while (!s_axil_arready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = ($urandom_range(0, 1) != 0);
    while (!(s_axil_rvalid && s_axil_rready)) begin
      @(negedge clk);
      s_axil_rready = ($urandom_range(0, 2) != 0);
    end
    data = s_axil_rdata;
    check(s_axil_rresp == 2'b00, $sformatf("read %h response OKAY", addr));
    @(negedge clk);
    s_axil_rready = 1'b0;
    axil_busy = 1'b0;
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] expected,
                            input string name);
    logic [31:0] value;
    axil_read(addr, value);
    check(value == expected, $sformatf("%s reads %h, expected %h", name, value, expected));
  endtask

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // RING SOFTWARE
  task automatic ring_setup(input int unsigned p, input int unsigned cmd_log2,
                            input int unsigned cpl_log2);
    sw_cmd_size[p] = RING_LOG2_W'(cmd_log2);
    sw_cpl_size[p] = RING_LOG2_W'(cpl_log2);
    for (int unsigned i = 0; i < (1 << cpl_log2); i++) begin
      mem[(cpl_base(p)>>4)+64'(i)] = '0;
    end
    axil_write(preg(p, R_CMD_BASE_LO), cmd_base(p) [31:0]);
    axil_write(preg(p, R_CMD_BASE_HI), cmd_base(p) [63:32]);
    axil_write(preg(p, R_CMD_SIZE), 32'(cmd_log2));
    axil_write(preg(p, R_CPL_BASE_LO), cpl_base(p) [31:0]);
    axil_write(preg(p, R_CPL_BASE_HI), cpl_base(p) [63:32]);
    axil_write(preg(p, R_CPL_SIZE), 32'(cpl_log2));
    axil_write(preg(p, R_CPL_CONS), 32'd0);
    axil_write(preg(p, R_CMD_PROD), 32'd0);
    sw_cmd_prod[p] = 0;
    sw_cmd_cons[p] = 0;
    sw_cpl_cons[p] = 0;
    sw_phase[p]    = 1'b1;
    accepted[p]    = 0;
    written[p]     = 0;
    consumed[p]    = 0;
    axil_write(preg(p, R_CTRL), 32'd1);
  endtask

  // Writes up to the wanted number of commands that fit, then rings the
  // doorbell once.
  task automatic submit(input int unsigned p, input int unsigned wanted,
                        output int unsigned written_count);
    int unsigned size;
    logic [31:0] value;
    size = 1 << sw_cmd_size[p];
    written_count = 0;
    if ((sw_cmd_prod[p] + 1) % size == sw_cmd_cons[p]) begin
      axil_read(preg(p, R_CMD_CONS), value);
      sw_cmd_cons[p] = int'(value);
    end
    while (written_count < wanted && (sw_cmd_prod[p] + 1) % size != sw_cmd_cons[p]) begin
      hem_cmd_t    command;
      logic [63:0] key;
      command = make_cmd(p);
      key = (cmd_base(p) >> 4) + 64'(sw_cmd_prod[p] * 2);
      mem[key] = command[127:0];
      mem[key+1] = command[255:128];
      exp_cmd[p].push_back(command);
      sw_cmd_prod[p] = (sw_cmd_prod[p] + 1) % size;
      written_count++;
    end
    if (written_count > 0) axil_write(preg(p, R_CMD_PROD), 32'(sw_cmd_prod[p]));
  endtask

  // Reads every new completion and hands the slots back.
  task automatic consume(input int unsigned p);
    int unsigned size;
    bit          moved;
    size  = 1 << sw_cpl_size[p];
    moved = 1'b0;
    forever begin
      hem_cpl_t entry;
      entry = hem_cpl_t'(mem_read((cpl_base(p) >> 4) + 64'(sw_cpl_cons[p])));
      if (entry.phase != sw_phase[p]) break;
      if (exp_cpl[p].size() == 0) begin
        check(1'b0, $sformatf("partition %0d completion %h not expected", p, entry.cookie));
      end else begin
        hem_cpl_req_t expected;
        expected = exp_cpl[p].pop_front();
        check(
            entry.cookie == expected.cookie && entry.status == expected.status
              && entry.partition == 8'(p) && entry.rsvd == '0,
            $sformatf(
            "partition %0d completion %h status %0d, expected %h status %0d",
            p,
            entry.cookie,
            entry.status,
            expected.cookie,
            expected.status
            ));
      end
      completed[p]++;
      consumed[p]++;
      sw_cpl_cons[p] = (sw_cpl_cons[p] + 1) % size;
      if (sw_cpl_cons[p] == 0) sw_phase[p] = !sw_phase[p];
      moved = 1'b1;
    end
    if (moved) axil_write(preg(p, R_CPL_CONS), 32'(sw_cpl_cons[p]));
  endtask

  // The expected completions follow the commands the scheduler popped.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned p = 0; p < P; p++) begin
        if (queue_pop[p]) begin
          hem_cpl_req_t request;
          request.partition = PART_W'(p);
          request.cookie    = queue_head[p].cookie;
          request.status    = hem_status_e'(32'(queue_head[p].cookie[3:0]) % 10);
          exp_cpl[p].push_back(request);
        end
      end
    end
  end

  // Submits and consumes on the partitions in the masks until every command
  // has completed or the cycle budget runs out.
  task automatic run_traffic(input logic [P-1:0] submit_mask, input logic [P-1:0] consume_mask,
                             input int unsigned per_partition, input int unsigned budget,
                             input bit must_finish = 1'b1);
    int unsigned     left     [P];
    longint unsigned deadline;
    bit              busy;
    deadline = $time + 64'(budget) * CLK_HALF * 2;
    for (int unsigned p = 0; p < P; p++) left[p] = submit_mask[p] ? per_partition : 0;
    do begin
      busy = 1'b0;
      for (int unsigned p = 0; p < P; p++) begin
        if (left[p] > 0) begin
          int unsigned count;
          submit(p, $urandom_range(1, left[p]), count);
          left[p] -= count;
          busy = 1'b1;
        end
        if (consume_mask[p]) begin
          consume(p);
          if (exp_cmd[p].size() > 0 || exp_cpl[p].size() > 0) busy = 1'b1;
        end
      end
      wait_cycles($urandom_range(0, 6));
    end while (busy && $time < deadline);
    if (must_finish) begin
      check(!busy, $sformatf("traffic on %b finished within %0d cycles", submit_mask, budget));
    end
  endtask

  // Memory can show a completion before its write response has advanced
  // CPL_PROD, so the indices are read once the write channel has settled.
  task automatic expect_idle_indices(input int unsigned p);
    wait_cycles(3 * max_write_latency + 20);
    expect_reg(preg(p, R_CMD_CONS), 32'(sw_cmd_prod[p]), $sformatf("CMD_CONS of %0d", p));
    expect_reg(preg(p, R_CPL_PROD), 32'(sw_cpl_cons[p]), $sformatf("CPL_PROD of %0d", p));
    expect_reg(preg(p, R_PSTATUS), {28'd0, sw_phase[p], 3'd0}, $sformatf("STATUS of %0d", p));
  endtask

  // TESTS
  task automatic test_reset_values();
    expect_reg(R_ID, 32'h48454D01, "ID");
    expect_reg(R_VRFS, 32'(CFG.vrfs), "VRFS");
    expect_reg(R_PARTITIONS, 32'(CFG.partitions), "PARTITIONS");
    expect_reg(R_STATUS, 32'd0, "STATUS before init done");
    expect_reg(R_IRQ_STATUS, 32'd0, "IRQ_STATUS");
    expect_reg(R_IRQ_ENABLE, 32'd0, "IRQ_ENABLE");
    expect_reg(R_MAX_WEIGHT, 32'd1, "MAX_WEIGHT");
    expect_reg(R_SCRUB_PERIOD, 32'd16, "SCRUB_PERIOD");
    expect_reg(R_MAP_VRF, 32'd0, "MAP_VRF");
    expect_reg(R_MAP_STATUS, 32'd0, "MAP_STATUS");
    expect_reg(R_RING_STOPPED, 32'd0, "RING_STOPPED");
    for (int unsigned p = 0; p < P; p++) begin
      expect_reg(preg(p, R_CMD_BASE_LO), 32'd0, "CMD_BASE_LO");
      expect_reg(preg(p, R_CMD_BASE_HI), 32'd0, "CMD_BASE_HI");
      expect_reg(preg(p, R_CMD_SIZE), 32'd1, "CMD_SIZE");
      expect_reg(preg(p, R_CMD_PROD), 32'd0, "CMD_PROD");
      expect_reg(preg(p, R_CMD_CONS), 32'd0, "CMD_CONS");
      expect_reg(preg(p, R_CPL_BASE_LO), 32'd0, "CPL_BASE_LO");
      expect_reg(preg(p, R_CPL_BASE_HI), 32'd0, "CPL_BASE_HI");
      expect_reg(preg(p, R_CPL_SIZE), 32'd1, "CPL_SIZE");
      expect_reg(preg(p, R_CPL_PROD), 32'd0, "CPL_PROD");
      expect_reg(preg(p, R_CPL_CONS), 32'd0, "CPL_CONS");
      expect_reg(preg(p, R_WEIGHT), 32'd1, "WEIGHT");
      expect_reg(preg(p, R_CTRL), 32'd0, "CTRL");
      // The first pass over a completion ring carries phase 1.
      expect_reg(preg(p, R_PSTATUS), 32'h8, "partition STATUS");
    end
    check(irq == 1'b0, "irq low after reset");
    check(max_weight == 8'd1 && weight[0] == 8'd1, "weight outputs after reset");
  endtask

  // The ECC block shows the log, counts and faulted flag it is given, and
  // turns writes into clear pulses.
  task automatic test_ecc_registers();
    hem_ecc_log_t log_value;
    expect_reg(R_ECC_LOG_STATUS, 32'd0, "ECC_LOG_STATUS after reset");
    expect_reg(R_FAULT_VRF, 32'd0, "FAULT_VRF after reset");
    expect_reg(R_FAULT_LAST, 32'd0, "FAULT_LAST after reset");

    log_value = '{
        valid: 1'b1,
        overflow: 1'b1,
        replica: 1'b1,
        source: 5'd17,
        word: 17'h1_2345,
        granule: 5'd13,
        syndrome: 9'h1A5
    };
    ecc_log = log_value;
    ecc_corrected = 32'hDEAD_BEEF;
    ecc_uncorrectable = 32'h0000_0123;
    fault_count = 13'd77;
    expect_reg(R_ECC_LOG_STATUS, 32'h0000_1113, "ECC_LOG_STATUS fields");
    expect_reg(R_ECC_LOG_WORD, 32'h0001_2345, "ECC_LOG_WORD");
    expect_reg(R_ECC_LOG_SYNDROME, 32'h000D_01A5, "ECC_LOG_SYNDROME");
    expect_reg(R_ECC_CORRECTED, 32'hDEAD_BEEF, "ECC_CORRECTED");
    expect_reg(R_ECC_UNCORRECTABLE, 32'h0000_0123, "ECC_UNCORRECTABLE");
    expect_reg(R_FAULT_STATUS, 32'h004D_0000, "FAULT_STATUS count");

    // clears: bit 0 for the log and the flag, any value for the counts,
    // nothing without byte strobe 0
    axil_write(R_ECC_LOG_STATUS, 32'h0000_0002);
    axil_write(R_ECC_LOG_STATUS, 32'h0000_0001, 4'b1110);
    check(log_clears == 0, "log cleared without bit 0 or its strobe");
    axil_write(R_ECC_LOG_STATUS, 32'h0000_0001);
    check(log_clears == 1, "one log clear pulse");
    axil_write(R_ECC_CORRECTED, 32'h0);
    axil_write(R_ECC_UNCORRECTABLE, 32'h1234_5678);
    axil_write(R_ECC_UNCORRECTABLE, 32'h1234_5678, 4'b0010);
    check(corrected_clears == 1 && uncorrectable_clears == 1, $sformatf(
          "count clears %0d and %0d", corrected_clears, uncorrectable_clears));

    // faulted flag of the selected VRF
    axil_write(R_FAULT_VRF, 32'hFFFF_F0A5);
    expect_reg(R_FAULT_VRF, 32'h0000_00A5, "FAULT_VRF masked to the VRF width");
    check(fault_select == VRF_W'(12'h0A5), "fault select output");
    fault_selected = 1'b1;
    expect_reg(R_FAULT_STATUS, 32'h004D_0001, "FAULT_STATUS flag");
    axil_write(R_FAULT_STATUS, 32'h0000_0000);
    check(fault_clears == 0, "flag cleared by a write of 0");
    axil_write(R_FAULT_STATUS, 32'h0000_0001);
    check(fault_clears == 1 && fault_clear_vrf == VRF_W'(12'h0A5), "one flag clear of the VRF");
    fault_selected = 1'b0;

    // interrupts from an uncorrectable error and a new faulted VRF
    axil_write(R_IRQ_ENABLE, IRQ_ECC | IRQ_FAULT);
    @(negedge clk);
    ecc_error_event = 1'b1;
    @(negedge clk);
    ecc_error_event = 1'b0;
    wait_cycles(2);
    check(irq == 1'b1, "irq from ECC");
    expect_reg(R_IRQ_STATUS, IRQ_ECC, "IRQ_STATUS.ECC");
    fault_event = '{valid: 1'b1, vrf: VRF_W'(12'h0C3)};
    @(negedge clk);
    fault_event = '0;
    expect_reg(R_IRQ_STATUS, IRQ_ECC | IRQ_FAULT, "IRQ_STATUS.FAULT");
    expect_reg(R_FAULT_LAST, 32'h8000_00C3, "FAULT_LAST");
    axil_write(R_IRQ_STATUS, IRQ_ECC | IRQ_FAULT);
    expect_reg(R_IRQ_STATUS, 32'd0, "IRQ_STATUS cleared");
    check(irq == 1'b0, "irq low after the clear");
    axil_write(R_IRQ_ENABLE, 32'd0);

    ecc_log = '0;
    ecc_corrected = '0;
    ecc_uncorrectable = '0;
    fault_count = '0;
  endtask

  task automatic test_register_access();
    logic [31:0] pattern;
    logic [31:0] value;

    // Global read-write registers with strobes
    axil_write(R_MAX_WEIGHT, 32'hFFFF_FF5A);
    expect_reg(R_MAX_WEIGHT, 32'h5A, "MAX_WEIGHT masked");
    check(max_weight == 8'h5A, "max_weight output");
    axil_write(R_MAX_WEIGHT, 32'h0);
    check(max_weight == 8'h1, "a MAX_WEIGHT of 0 taken as 1");
    axil_write(R_MAX_WEIGHT, 32'h5A);
    axil_write(R_SCRUB_PERIOD, 32'h0000_0033, 4'b0010);
    expect_reg(R_SCRUB_PERIOD, 32'd16, "SCRUB_PERIOD unchanged by strobe 1");
    axil_write(R_SCRUB_PERIOD, 32'h0000_0033, 4'b0001);
    expect_reg(R_SCRUB_PERIOD, 32'h33, "SCRUB_PERIOD");
    axil_write(R_MAP_VRF, 32'hFFFF_FFFF, 4'b0001);
    expect_reg(R_MAP_VRF, 32'h0FF, "MAP_VRF low byte");
    axil_write(R_MAP_VRF, 32'h0000_0A00, 4'b0010);
    expect_reg(R_MAP_VRF, 32'hAFF, "MAP_VRF high byte");
    axil_write(R_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(R_IRQ_ENABLE, 32'h7F, "IRQ_ENABLE");
    axil_write(R_IRQ_ENABLE, 32'h0);

    // Read-only and unmapped addresses
    axil_write(R_ID, 32'h1234_5678);
    expect_reg(R_ID, 32'h48454D01, "ID after write");
    expect_reg(16'h030, 32'd0, "unmapped 0x030");
    expect_reg(16'h0FC, 32'd0, "unmapped 0x0FC");
    expect_reg(preg(P, R_CMD_BASE_LO), 32'd0, "partition block past the last");
    expect_reg(preg(0, 16'h34), 32'd0, "unmapped partition offset 0x34");
    expect_reg(16'hFFFC, 32'd0, "unmapped 0xFFFC");
    axil_write(preg(P, R_CMD_BASE_LO), 32'hFFFF_FFFF);
    axil_write(16'h0FC, 32'hFFFF_FFFF);
    expect_reg(preg(0, R_CMD_BASE_LO), 32'd0, "unmapped write leaves partition 0");

    // Partition read-write registers
    for (int unsigned p = 0; p < P; p++) begin
      pattern = $urandom;
      axil_write(preg(p, R_CMD_BASE_LO), pattern);
      expect_reg(preg(p, R_CMD_BASE_LO), pattern & 32'hFFFF_FFE0, "CMD_BASE_LO");
      pattern = $urandom;
      axil_write(preg(p, R_CMD_BASE_HI), pattern);
      expect_reg(preg(p, R_CMD_BASE_HI), pattern, "CMD_BASE_HI");
      axil_write(preg(p, R_CMD_SIZE), 32'hFFFF_FFF7);
      expect_reg(preg(p, R_CMD_SIZE), 32'h7, "CMD_SIZE");
      pattern = $urandom;
      axil_write(preg(p, R_CMD_PROD), pattern, 4'b0001);
      // An index is kept modulo the ring size, here 2^7 entries.
      expect_reg(preg(p, R_CMD_PROD), pattern & 32'h7F, "CMD_PROD low byte");
      pattern = $urandom;
      axil_write(preg(p, R_CPL_BASE_LO), pattern);
      expect_reg(preg(p, R_CPL_BASE_LO), pattern & 32'hFFFF_FFF0, "CPL_BASE_LO");
      pattern = $urandom;
      axil_write(preg(p, R_CPL_BASE_HI), pattern);
      expect_reg(preg(p, R_CPL_BASE_HI), pattern, "CPL_BASE_HI");
      axil_write(preg(p, R_CPL_SIZE), 32'h0000_000F);
      expect_reg(preg(p, R_CPL_SIZE), 32'hF, "CPL_SIZE");
      pattern = $urandom;
      axil_write(preg(p, R_CPL_CONS), pattern);
      expect_reg(preg(p, R_CPL_CONS), pattern & 32'h7FFF, "CPL_CONS");
      axil_write(preg(p, R_WEIGHT), 32'h0000_0000);
      expect_reg(preg(p, R_WEIGHT), 32'h0, "WEIGHT 0");
      check(weight[p] == 8'd1, "WEIGHT 0 is taken as 1");
      axil_write(preg(p, R_WEIGHT), 32'h0000_00C8);
      check(weight[p] == 8'hC8, "weight output");
      axil_write(preg(p, R_CMD_CONS), 32'hFFFF);
      expect_reg(preg(p, R_CMD_CONS), 32'h0, "CMD_CONS is read-only");
      axil_write(preg(p, R_CTRL), 32'h0000_0002);
      expect_reg(preg(p, R_CTRL), 32'h0, "RESTART reads 0");
    end

    // Ring geometry is frozen while enabled
    axil_write(preg(1, R_CMD_BASE_LO), 32'h0000_1000);
    axil_write(preg(1, R_CMD_BASE_HI), 32'h0000_0011);
    axil_write(preg(1, R_CPL_BASE_HI), 32'h0000_0022);
    axil_write(preg(1, R_CTRL), 32'h1);
    axil_write(preg(1, R_CMD_BASE_LO), 32'h0000_2000);
    axil_write(preg(1, R_CMD_BASE_HI), 32'h0000_0077);
    axil_write(preg(1, R_CMD_SIZE), 32'h3);
    axil_write(preg(1, R_CPL_BASE_LO), 32'h0000_3000);
    axil_write(preg(1, R_CPL_BASE_HI), 32'h0000_0099);
    axil_write(preg(1, R_CPL_SIZE), 32'h2);
    axil_write(preg(1, R_CMD_PROD), 32'h5);
    axil_read(preg(1, R_CMD_BASE_LO), value);
    check(value == 32'h1000, "CMD_BASE_LO ignored while enabled");
    axil_read(preg(1, R_CMD_BASE_HI), value);
    check(value == 32'h11, "CMD_BASE_HI ignored while enabled");
    expect_reg(preg(1, R_CPL_BASE_HI), 32'h22, "CPL_BASE_HI ignored while enabled");
    expect_reg(preg(1, R_CMD_SIZE), 32'h7, "CMD_SIZE ignored while enabled");
    expect_reg(preg(1, R_CPL_SIZE), 32'hF, "CPL_SIZE ignored while enabled");
    expect_reg(preg(1, R_CMD_PROD), 32'h5, "CMD_PROD taken while enabled");
    axil_write(preg(1, R_CTRL), 32'h0);
    axil_write(preg(1, R_CMD_PROD), 32'h0);
    axil_write(R_MAX_WEIGHT, 32'h1);
  endtask

  // A write whose response waits for another unit's answer. The answer is
  // given only after the request has been seen for a few cycles, and no
  // response may come before it.
  bit answer_given;

  task automatic answered_write(input logic [15:0] addr, input logic [31:0] data,
                                input string name, input logic [3:0] strb = 4'hF);
    bit written;
    bit early;
    written = 1'b0;
    early   = 1'b0;
    fork
      begin
        axil_write(addr, data, strb);
        written = 1'b1;
      end
      begin
        while (!written) begin
          @(posedge clk);
          if (s_axil_bvalid && !answer_given) early = 1'b1;
        end
      end
      begin
        wait_cycles(2000);
      end
    join_any
    disable fork;
    check(written, $sformatf("%s write answered within 2000 cycles", name));
    check(!early, $sformatf("%s write response after the answer", name));
    if (!written) begin
      @(negedge clk);
      s_axil_awvalid = 1'b0;
      s_axil_wvalid  = 1'b0;
      s_axil_bready  = 1'b0;
      axil_busy      = 1'b0;
    end
  endtask

  // Scrubber control, counter snapshot and walk chunk registers, against the
  // register table of the specification.
  task automatic test_maint_registers();
    logic [CTR_W-1:0]         hit_sum;
    logic [CTR_W-1:0]         miss_sum;
    logic [CTR_W-1:0]         error_sum;
    logic [VRF_W-1:0]         vrf;
    logic [2*32-1:0]          wide;

    expect_reg(16'h080, 32'd0, "SCRUB_CTRL after reset");
    check(scrub_enable == 1'b0, "scrubber disabled after reset");
    axil_write(16'h080, 32'h1);
    check(scrub_enable == 1'b1, "SCRUB_CTRL.ENABLE sets the enable");
    expect_reg(16'h080, 32'h1, "SCRUB_CTRL reads ENABLE");
    axil_write(16'h0C0, 32'h10);
    axil_write(R_MAX_WEIGHT, 32'h1);
    check(scrub_enable == 1'b1, "enable kept over writes of other registers");
    axil_write(16'h080, 32'h3);
    check(scrub_clears == 1, $sformatf("one clear pulse from CLEAR, got %0d", scrub_clears));
    expect_reg(16'h080, 32'h1, "SCRUB_CTRL.CLEAR reads 0");
    axil_write(16'h080, 32'h0, 4'b1110);
    check(scrub_enable == 1'b1, "SCRUB_CTRL ignored without byte strobe 0");
    axil_write(16'h080, 32'h0);
    check(scrub_enable == 1'b0, "SCRUB_CTRL.ENABLE cleared");
    check(scrub_clears == 1, "no clear pulse without CLEAR");

    expect_reg(16'h0C0, 32'h10, "WALK_CHUNK");
    check(walk_chunk == CHUNK_W'(16), "walk chunk output 16");
    axil_write(16'h0C0, 32'h0);
    expect_reg(16'h0C0, 32'h0, "WALK_CHUNK of 0 reads back 0");
    check(walk_chunk == CHUNK_W'(1), "WALK_CHUNK of 0 acts as 1");
    axil_write(16'h0C0, 32'h5);
    check(walk_chunk == CHUNK_W'(5), "walk chunk output 5");
    axil_write(16'h0C0, 32'h10);

    // Snapshots: the request is held until both lanes answer, and the
    // registers give the sum of the lanes' counts.
    for (int unsigned round = 0; round < 4; round++) begin
      bit clear;
      vrf   = VRF_W'($urandom_range(0, CFG.vrfs - 1));
      clear = round[0];
      axil_write(16'h0A0, 32'(vrf));
      expect_reg(16'h0A0, 32'(vrf), "CTR_VRF");
      for (int unsigned lane = 0; lane < 2; lane++) begin
        ctr_hit[lane]   = CTR_W'({$urandom, $urandom}) >> 1;
        ctr_miss[lane]  = CTR_W'({$urandom, $urandom}) >> 1;
        ctr_error[lane] = CTR_W'({$urandom, $urandom}) >> 1;
      end
      hit_sum   = ctr_hit[0] + ctr_hit[1];
      miss_sum  = ctr_miss[0] + ctr_miss[1];
      error_sum = ctr_error[0] + ctr_error[1];
      answer_given = 1'b0;
      fork
        answered_write(16'h0A4, clear ? 32'h2 : 32'h1, "CTR_CTRL");
        begin
          int unsigned waited;
          waited = 0;
          while (ctr_valid !== 1'b1 && waited < 1000) begin
            @(negedge clk);
            waited++;
          end
          check(ctr_valid === 1'b1, "counter request raised");
          check(ctr_vrf == vrf && ctr_clear == clear, $sformatf(
                "counter request for VRF %0d clear %0d, got %0d %0d", vrf, clear, ctr_vrf,
                ctr_clear));
          wait_cycles($urandom_range(2, 6));
          check(ctr_valid === 1'b1, "counter request held until answered");
          answer_given = 1'b1;
          ctr_done = 2'b11;
          @(negedge clk);
          ctr_done = 2'b00;
        end
      join
      ctr_hit   = '0;
      ctr_miss  = '0;
      ctr_error = '0;
      wait_cycles(2);
      check(ctr_valid !== 1'b1, "counter request dropped after the answer");
      wide = 64'(hit_sum);
      expect_reg(16'h0A8, wide[31:0], "CTR_HIT_LO");
      expect_reg(16'h0AC, wide[63:32], "CTR_HIT_HI");
      wide = 64'(miss_sum);
      expect_reg(16'h0B0, wide[31:0], "CTR_MISS_LO");
      expect_reg(16'h0B4, wide[63:32], "CTR_MISS_HI");
      wide = 64'(error_sum);
      expect_reg(16'h0B8, wide[31:0], "CTR_ERROR_LO");
      expect_reg(16'h0BC, wide[63:32], "CTR_ERROR_HI");
      expect_reg(16'h0A4, 32'd0, "CTR_CTRL reads 0");
    end
  endtask

  // Reservation and cap writes go to the entry of ACCT_SELECT, wait for the
  // allocator's decision, and leave ACCT_STATUS.REFUSED as it decided. The
  // allocator is asked for bits 16:0 of the entry merged with the written
  // bytes, whatever the data holds above them.
  task automatic test_account_registers();
    axil_write(R_IRQ_STATUS, 32'hFFFF_FFFF);
    for (int unsigned round = 0; round < 16; round++) begin
      logic [PART_W-1:0]  partition;
      logic [CLASS_W-1:0] class_index;
      logic [31:0]        data;
      logic [3:0]         strb;
      logic [31:0]        merged;
      logic [16:0]        value;
      logic [15:0]        offset;
      bit                 cap;
      bit                 refuse;
      partition   = PART_W'($urandom_range(0, P - 1));
      class_index = CLASS_W'($urandom_range(0, 16));
      cap         = round[0];
      refuse      = round[1] ^ round[2];
      offset      = cap ? 16'h048 : 16'h044;

      // Stored entry and written bytes
      acct_reservation = 17'($urandom);
      acct_cap         = 17'($urandom);
      data             = $urandom;
      strb             = 4'hF;
      if (round >= 8) begin
        data[31:17] = 15'($urandom_range(1, 32'h7FFF));
        strb        = 4'($urandom_range(1, 15));
      end
      merged = cap ? 32'(acct_cap) : 32'(acct_reservation);
      for (int unsigned b = 0; b < 4; b++) begin
        if (strb[b]) merged[8*b+:8] = data[8*b+:8];
      end
      value = merged[16:0];

      axil_write(16'h040, {19'd0, class_index, 4'd0, partition});
      expect_reg(16'h040, {19'd0, class_index, 4'd0, partition}, "ACCT_SELECT");
      check(acct_partition == partition && acct_class == class_index, "account select outputs");
      answer_given = 1'b0;
      fork
        answered_write(offset, data, cap ? "ACCT_CAP" : "ACCT_RESERVATION", strb);
        begin
          int unsigned waited;
          waited = 0;
          while (acct_write_valid !== 1'b1 && waited < 1000) begin
            @(negedge clk);
            waited++;
          end
          check(acct_write_valid === 1'b1, "account write request raised");
          check(acct_write_cap == cap, $sformatf("account write of the %s", cap ? "cap" :
                                                 "reservation"));
          check(acct_write_value == value, $sformatf(
                "account write value %h, expected %h (data %h, strobes %b)", acct_write_value,
                value, data, strb));
          wait_cycles($urandom_range(2, 6));
          check(acct_write_valid === 1'b1, "account write request held until answered");
          answer_given       = 1'b1;
          acct_write_done    = 1'b1;
          acct_write_refused = refuse;
          @(negedge clk);
          acct_write_done    = 1'b0;
          acct_write_refused = 1'b0;
        end
      join
      wait_cycles(2);
      check(acct_write_valid !== 1'b1, "account write request dropped after the answer");
      expect_reg(16'h058, 32'(refuse), "ACCT_STATUS.REFUSED");
      expect_reg(R_IRQ_STATUS, refuse ? 32'h10 : 32'h0, "IRQ_STATUS.RESV_REFUSED");
      axil_write(R_IRQ_STATUS, 32'hFFFF_FFFF);
    end

    // Reads show the allocator's entry
    acct_reservation = 17'h0_1234;
    acct_cap         = 17'h1_0F0F;
    acct_used        = 17'h0_0777;
    class_free       = 17'h1_2345;
    class_deferred   = 17'h0_0042;
    expect_reg(16'h044, 32'h0_1234, "ACCT_RESERVATION");
    expect_reg(16'h048, 32'h1_0F0F, "ACCT_CAP");
    expect_reg(16'h04C, 32'h0_0777, "ACCT_USED");
    expect_reg(16'h050, 32'h1_2345, "CLASS_FREE");
    expect_reg(16'h054, 32'h0_0042, "CLASS_DEFERRED");
    acct_reservation = '0;
    acct_cap         = '0;
    acct_used        = '0;
    class_free       = '0;
    class_deferred   = '0;
  endtask

  task automatic test_round_robin();
    int unsigned last;
    int unsigned takes;
    last  = 3;
    takes = 0;
    for (int unsigned step = 0; step < 400; step++) begin
      int expected;
      @(negedge clk);
      arb_req  = 4'($urandom);
      arb_take = arb_req != '0 && $urandom_range(0, 3) != 0;
      #1;
      expected = -1;
      for (int unsigned k = 1; k <= 4 && expected < 0; k++) begin
        if (arb_req[(last+k)%4]) expected = int'((last + k) % 4);
      end
      if (expected < 0) begin
        check(!arb_valid && arb_grant == '0, "arbiter idle without requests");
      end else begin
        check(arb_valid && arb_index == 2'(expected) && arb_grant == 4'(1 << expected),
              $sformatf("requests %b after grant %0d: grant %0d, expected %0d", arb_req, last,
                        arb_index, expected));
        if (arb_take) begin
          last = int'(expected);
          takes++;
        end
      end
    end
    @(negedge clk);
    arb_req  = '0;
    arb_take = 1'b0;
    check(takes > 100, "arbiter grants taken");
  endtask

  // AW before W, W before AW and both together, with random back-pressure.
  task automatic test_write_order();
    for (int order = 0; order < 3; order++) begin
      for (int unsigned i = 0; i < 4; i++) begin
        logic [31:0] pattern;
        pattern = $urandom;
        axil_write(preg(i % P, R_CPL_BASE_HI), pattern, 4'hF, order);
        expect_reg(preg(i % P, R_CPL_BASE_HI), pattern, $sformatf("write order %0d", order));
      end
    end
  endtask

  task automatic test_map();
    longint unsigned        start;
    logic            [31:0] value;
    int unsigned            answers;

    // Taken
    axil_write(R_MAP_VRF, 32'd17);
    answers = map_answers;
    start   = $time;
    axil_write(R_MAP_PARTITION, 32'd3);
    check(map_answers == answers + 1, "map write asked the map once");
    check(map_model[17] == 4'd3, "map write taken");
    expect_reg(R_MAP_STATUS, 32'd0, "MAP_STATUS after a taken write");
    expect_reg(R_MAP_PARTITION, 32'd3, "MAP_PARTITION read");

    // Refused
    map_busy[18] = 1'b1;
    axil_write(R_MAP_VRF, 32'd18);
    axil_write(R_MAP_PARTITION, 32'd2);
    check(map_model[18] == 4'd0, "map write refused leaves the map");
    expect_reg(R_MAP_STATUS, 32'h2, "MAP_STATUS.REFUSED");
    axil_read(R_IRQ_STATUS, value);
    check((value & IRQ_MAP_REFUSED) != 0, "IRQ_STATUS.MAP_REFUSED");
    expect_reg(R_MAP_PARTITION, 32'd0, "MAP_PARTITION after refusal");

    // Interrupt enable and RW1C
    check(irq == 1'b0, "irq low while disabled");
    axil_write(R_IRQ_ENABLE, IRQ_MAP_REFUSED);
    wait_cycles(1);
    check(irq == 1'b1, "irq high when enabled");
    axil_write(R_IRQ_STATUS, ~IRQ_MAP_REFUSED);
    axil_read(R_IRQ_STATUS, value);
    check((value & IRQ_MAP_REFUSED) != 0, "RW1C ignores zeros");
    axil_write(R_IRQ_STATUS, IRQ_MAP_REFUSED);
    axil_read(R_IRQ_STATUS, value);
    check((value & IRQ_MAP_REFUSED) == 0, "RW1C clears ones");
    wait_cycles(1);
    check(irq == 1'b0, "irq low after clear");
    axil_write(R_IRQ_ENABLE, 32'h0);

    // A taken write clears REFUSED
    map_busy[18] = 1'b0;
    axil_write(R_MAP_PARTITION, 32'd1);
    expect_reg(R_MAP_STATUS, 32'd0, "MAP_STATUS cleared by a taken write");
    expect_reg(R_MAP_PARTITION, 32'd1, "MAP_PARTITION after taken write");

    // Held response: the B handshake comes after the map answer
    for (int unsigned i = 0; i < 6; i++) begin
      axil_write(R_MAP_VRF, 32'(i + 40));
      map_busy[i+40] = (i % 2) == 1;
      axil_write(R_MAP_PARTITION, 32'(i % P));
      check(bresp_time > map_answer_time, "map write response after the answer");
      expect_reg(R_MAP_PARTITION, (i % 2) == 1 ? 32'd0 : 32'(i % P), "map read back");
    end
    axil_write(R_IRQ_STATUS, 32'h1F);
  endtask

  // HELD RESPONSE MONITOR
  always @(posedge clk) begin
    if (s_axil_bvalid && s_axil_bready) bresp_time <= $time;
    if (rst_n && s_axil_bvalid && map_wr.valid) held_violations++;
  end

  // Fetch waits for init; then two partitions run with wrapping rings.
  task automatic test_init_and_wrap();
    int unsigned count;
    int unsigned ar_before;
    logic [31:0] value;
    ring_setup(0, 2, 2);
    ring_setup(1, 3, 2);
    submit(0, 1, count);
    submit(1, 1, count);
    ar_before = ar_count;
    wait_cycles(200);
    check(ar_count == ar_before && queue_valid == '0, "no fetch before init done");
    init_done = 1'b1;
    expect_reg(R_STATUS, 32'd1, "STATUS.INIT_DONE");
    run_traffic(4'b0011, 4'b0011, 23, 40000);
    for (int unsigned p = 0; p < 2; p++) begin
      expect_idle_indices(p);
    end
    check(fetched[0] == 24 && fetched[1] == 24, "every command fetched once");
    axil_read(R_IRQ_STATUS, value);
    check(value == IRQ_CPL, $sformatf("IRQ_STATUS %h after completions", value));
    axil_write(R_IRQ_ENABLE, IRQ_CPL | IRQ_RING_ERROR);
    wait_cycles(1);
    check(irq == 1'b1, "irq from CPL");
    axil_write(R_IRQ_STATUS, IRQ_CPL);
    expect_reg(R_IRQ_STATUS, 32'd0, "CPL cleared");
    wait_cycles(1);
    check(irq == 1'b0, "irq low after CPL clear");
    axil_write(R_IRQ_ENABLE, 32'd0);
  endtask

  // The completion ring of partition 0 fills while partition 1 runs.
  task automatic test_full_cpl_ring();
    int unsigned done_before;
    logic [31:0] value;
    done_before = completed[0];
    run_traffic(4'b0011, 4'b0010, 9, 40000);
    wait_cycles(400);
    axil_read(preg(0, R_CPL_PROD), value);
    check(int'(value) == (sw_cpl_cons[0] + 3) % 4, "full completion ring holds size - 1");
    check(cpl_free[0] == '0, "no credit on a full completion ring");
    check(exp_cmd[1].size() == 0 && exp_cpl[1].size() == 0, "partition 1 ran past the full ring");
    run_traffic(4'b0000, 4'b0011, 0, 40000);
    check(completed[0] == done_before + 9, "partition 0 completes after draining");
    expect_idle_indices(0);
    expect_idle_indices(1);
  endtask

  // The error response comes on one beat of a command's two, the first or
  // the last.
  task automatic test_read_error(int unsigned beat);
    logic [31:0] value;
    int unsigned ar_before;
    int unsigned bad_index;
    logic [63:0] key;
    axil_write(R_IRQ_STATUS, 32'h1F);
    axil_write(R_IRQ_ENABLE, IRQ_RING_ERROR);
    bad_index = (sw_cmd_prod[1] + 2) % 8;
    key = (cmd_base(1) >> 4) + 64'(bad_index * 2 + beat);
    read_error_at[key] = RESP_SLVERR;
    watch_read_addr = cmd_base(1) + 64'(bad_index * 32);
    watch_reads = 0;
    run_traffic(4'b0011, 4'b0011, 6, 6000, 1'b0);
    axil_read(preg(1, R_PSTATUS), value);
    check(value[0] == 1'b1 && value[2:1] == RESP_SLVERR, "read error stops partition 1");
    expect_reg(R_RING_STOPPED, 32'h2, "RING_STOPPED");
    expect_reg(preg(1, R_CMD_CONS), 32'(bad_index), "CMD_CONS points at the failed command");
    axil_read(R_IRQ_STATUS, value);
    check((value & IRQ_RING_ERROR) != 0 && irq, "RING_ERROR interrupt");
    check(exp_cmd[0].size() == 0 && exp_cpl[0].size() == 0, "partition 0 continued");
    check(exp_cmd[1].size() == 4, "partition 1 keeps the failed command and later ones");
    read_error_at.delete(key);
    ar_before = ar_count;
    wait_cycles(300);
    check(ar_count == ar_before, "a stopped partition fetches nothing");
    check(watch_reads == 1, $sformatf("failed command read %0d times before RESTART", watch_reads));
    expect_reg(preg(1, R_CMD_CONS), 32'(bad_index), "CMD_CONS held until RESTART");
    axil_write(preg(1, R_CTRL), 32'h3);
    expect_reg(R_RING_STOPPED, 32'h0, "RESTART clears STOPPED");
    run_traffic(4'b0000, 4'b0011, 0, 20000);
    check(watch_reads == 2, "fetching resumes at the failed command");
    watch_read_addr = '1;
    expect_idle_indices(1);
    axil_write(R_IRQ_STATUS, 32'h1F);
    axil_write(R_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_write_error();
    logic [31:0] value;
    int unsigned aw_before;
    int unsigned pending;
    int unsigned bad_index;
    logic [63:0] key;
    bad_index = (sw_cpl_cons[1] + 1) % 4;
    key = (cpl_base(1) >> 4) + 64'(bad_index);
    write_error_at[key] = RESP_DECERR;
    watch_write_addr = cpl_base(1) + 64'(bad_index * 16);
    watch_writes = 0;
    run_traffic(4'b0011, 4'b0011, 5, 6000, 1'b0);
    axil_read(preg(1, R_PSTATUS), value);
    check(value[0] == 1'b1 && value[2:1] == RESP_DECERR, "write error stops partition 1");
    // CPL_PROD stays at the first completion of the burst that failed.
    check(failed_write_index[1] >= 0
          && (bad_index + 4 - failed_write_index[1]) % 4 < failed_write_beats[1],
          $sformatf("failed burst from %0d holds slot %0d", failed_write_index[1], bad_index));
    expect_reg(preg(1, R_CPL_PROD), 32'(failed_write_index[1]), "CPL_PROD stays at the failed burst");
    check(exp_cmd[0].size() == 0 && exp_cpl[0].size() == 0, "partition 0 continued");
    check(exp_cpl[1].size() >= 1, "partition 1 keeps its completions");
    write_error_at.delete(key);
    aw_before = aw_to[1];
    pending   = exp_cpl[1].size();
    wait_cycles(300);
    check(aw_to[1] == aw_before, "a stopped partition writes no completion");
    check(watch_writes == 1, $sformatf(
          "failed completion written %0d times before RESTART", watch_writes));
    check(exp_cpl[1].size() == pending, "kept completions wait for RESTART");
    expect_reg(preg(1, R_CPL_PROD), 32'(failed_write_index[1]), "CPL_PROD held until RESTART");
    axil_write(preg(1, R_CTRL), 32'h3);
    run_traffic(4'b0000, 4'b0011, 0, 20000);
    check(watch_writes == 2, "the kept completion is written again after RESTART");
    watch_write_addr = '1;
    expect_idle_indices(1);
    axil_write(R_IRQ_STATUS, 32'h1F);
  endtask

  task automatic test_enable_reset();
    run_traffic(4'b0011, 4'b0011, 3, 20000);
    axil_write(preg(0, R_CTRL), 32'h0);
    axil_write(preg(1, R_CTRL), 32'h0);
    expect_reg(preg(0, R_CMD_CONS), 32'(sw_cmd_prod[0]), "CMD_CONS kept while disabled");
    ring_setup(0, 3, 3);
    ring_setup(1, 2, 3);
    for (int unsigned p = 0; p < 2; p++) begin
      expect_reg(preg(p, R_CMD_CONS), 32'd0, "ENABLE resets CMD_CONS");
      expect_reg(preg(p, R_CPL_PROD), 32'd0, "ENABLE resets CPL_PROD");
      expect_reg(preg(p, R_PSTATUS), 32'h8, "ENABLE resets the phase");
    end
    run_traffic(4'b0011, 4'b0011, 12, 40000);
    expect_idle_indices(0);
    expect_idle_indices(1);
  endtask

  task automatic test_random_traffic();
    ready_percent       = 30;
    max_latency         = 30;
    write_ready_percent = 30;
    max_write_latency   = 30;
    pop_percent         = 20;
    max_exec            = 60;
    ring_setup(2, 1, 1);
    ring_setup(3, 4, 5);
    run_traffic(4'b1111, 4'b1111, 30, 200000);
    for (int unsigned p = 0; p < P; p++) expect_idle_indices(p);
    ready_percent       = 90;
    max_latency         = 2;
    write_ready_percent = 90;
    max_write_latency   = 2;
    pop_percent         = 90;
    max_exec            = 3;
    run_traffic(4'b1111, 4'b1111, 30, 100000);
    for (int unsigned p = 0; p < P; p++) expect_idle_indices(p);

    // Slow completion writes behind a fast scheduler fill the buffers.
    ready_percent       = 100;
    max_latency         = 0;
    write_ready_percent = 10;
    max_write_latency   = 60;
    pop_percent         = 100;
    max_exec            = 0;
    run_traffic(4'b1000, 4'b1000, 40, 100000);
    expect_idle_indices(3);
    ready_percent       = 70;
    max_latency         = 8;
    write_ready_percent = 70;
    max_write_latency   = 8;
    pop_percent         = 50;
    max_exec            = 20;
  endtask

  // Reset in mid traffic: every port closes, registers return to their
  // reset values and an access in the first cycle after reset completes.
  task automatic test_reset_mid_traffic();
    logic        [31:0] value;
    bit                 closed;
    int unsigned        count;
    for (int unsigned p = 0; p < 4; p++) begin
      submit(p, 3, count);
    end
    wait_cycles($urandom_range(5, 40));
    @(negedge clk);
    rst_n  = 1'b0;
    closed = 1'b1;
    repeat (4) begin
      @(negedge clk);
      closed &= !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid
          && !s_axil_rvalid && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid
          && !m_axi_rready && !m_axi_bready && !irq && queue_valid == '0 && !cpl_ready;
    end
    check(closed, "every port closed during reset");
    for (int unsigned p = 0; p < P; p++) begin
      exp_cmd[p].delete();
      exp_cpl[p].delete();
      sw_cmd_prod[p] = 0;
      sw_cmd_cons[p] = 0;
      sw_cpl_cons[p] = 0;
      sw_phase[p]    = 1'b1;
      accepted[p]    = 0;
      written[p]     = 0;
      consumed[p]    = 0;
    end
    axil_busy      = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_rready  = 1'b0;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = preg(0, R_CMD_SIZE);
    rst_n          = 1'b1;
    axil_busy      = 1'b1;
    #1;
    while (!s_axil_arready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    while (!s_axil_rvalid) @(negedge clk);
    value = s_axil_rdata;
    @(negedge clk);
    s_axil_rready = 1'b0;
    axil_busy = 1'b0;
    check(value == 32'd1, "read in the first cycle after reset returns the reset value");
    expect_reg(preg(1, R_CTRL), 32'd0, "CTRL after reset");
    expect_reg(R_IRQ_STATUS, 32'd0, "IRQ_STATUS after reset");
    ring_setup(0, 2, 2);
    ring_setup(1, 2, 1);
    run_traffic(4'b0011, 4'b0011, 10, 40000);
    expect_idle_indices(0);
    expect_idle_indices(1);
  endtask

  // Software reads a completion and hands its slot back while the write
  // response of that completion is still held by the memory, so CPL_CONS
  // passes CPL_PROD. The places already given to started commands must stay
  // given, and every later completion must still arrive, in order.
  bit          credit_watch;
  int unsigned credit_drops;

  always @(posedge clk) begin
    if (rst_n && credit_watch && started[2] > 32'(cpl_free[2])) begin
      credit_drops++;
      if (credit_drops < 5) begin
        $display("FAIL at %0t: partition 2 has %0d commands started and %0d places", $time,
                 started[2], cpl_free[2]);
      end
    end
  end

  task automatic test_cpl_consumed_early();
    localparam int unsigned PART = 2;
    localparam int unsigned WAIT_LIMIT = 2000;
    int unsigned count;
    int unsigned done_before;
    int unsigned waited;
    logic [31:0] value;
    hem_cpl_t    entry;
    ring_setup(PART, 3, 3);
    done_before  = completed[PART];
    credit_drops = 0;
    credit_watch = 1'b1;
    bresp_hold   = 1'b1;
    submit(PART, 1, count);

    waited = 0;
    do begin
      wait_cycles(1);
      waited++;
      entry = hem_cpl_t'(mem_read(cpl_base(PART) >> 4));
    end while (entry.phase != sw_phase[PART] && waited < WAIT_LIMIT);
    check(entry.phase == sw_phase[PART], "first completion written with its response held");

    // Later commands are started and kept running across the early consume.
    hold_cpl = 1'b1;
    submit(PART, 5, count);
    check(count == 5, $sformatf("%0d of 5 commands submitted", count));
    waited = 0;
    while (started[PART] == 0 && waited < WAIT_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    check(started[PART] > 0, "commands running when the first completion is consumed");
    axil_read(preg(PART, R_CPL_PROD), value);
    check(value == 32'd0, $sformatf("CPL_PROD %0d before the write response", value));

    consume(PART);
    check(completed[PART] > done_before, "first completion consumed early");
    axil_read(preg(PART, R_CPL_PROD), value);
    check(value == 32'd0, $sformatf("CPL_PROD %0d still waits for the response", value));
    wait_cycles(50);
    hold_cpl   = 1'b0;
    bresp_hold = 1'b0;

    run_traffic('0, 4'(1 << PART), 0, 20000);
    credit_watch = 1'b0;
    check(completed[PART] == done_before + 6, $sformatf(
          "%0d of 6 completions after an early consume", completed[PART] - done_before));
    check(credit_drops == 0, $sformatf("completion places taken back in %0d cycles",
                                        credit_drops));
    expect_idle_indices(PART);
    pop_percent = 50;
    max_exec    = 20;
  endtask


  // COMPLETION AT A FULL BUFFER
  // The scheduler model starts commands without completion credit while
  // every write response is held, so a completion arrives for a buffer that
  // is full. It must wait in the skid slot with the port closed, and every
  // completion must still be written once, in order, after the responses
  // return.
  task automatic test_cpl_skid();
    localparam int unsigned PART = 1;
    localparam int unsigned COMMANDS = CFG.queue_depth + 3;
    localparam int unsigned WAIT_LIMIT = 4000;
    int unsigned count;
    int unsigned done_before;
    int unsigned refused_before;
    int unsigned waited;
    axil_write(preg(PART, R_CTRL), 32'h0);
    ring_setup(PART, 5, 5);
    done_before    = completed[PART];
    refused_before = cpl_refused;
    bresp_hold     = 1'b1;
    credit_ignore  = 1'b1;
    submit(PART, COMMANDS, count);
    check(count == COMMANDS, $sformatf("%0d of %0d commands submitted", count, COMMANDS));

    waited = 0;
    while (u_ring_engine.u_cpl_writer.skid_valid_q !== 1'b1 && waited < WAIT_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    check(u_ring_engine.u_cpl_writer.skid_valid_q === 1'b1,
          "completion for a full buffer held in the skid slot");
    wait_cycles(2);
    check(cpl_ready === 1'b0, "completion port closed while the skid slot is taken");
    wait_cycles(200);
    check(cpl_refused > refused_before, "completions refused while the buffer is full");

    credit_ignore = 1'b0;
    bresp_hold    = 1'b0;
    run_traffic('0, 4'(1 << PART), 0, 20000);
    check(completed[PART] == done_before + COMMANDS, $sformatf(
          "%0d of %0d completions after the buffer was full", completed[PART] - done_before,
          COMMANDS));
    check(u_ring_engine.u_cpl_writer.skid_valid_q === 1'b0 && cpl_ready === 1'b1,
          "skid slot drained and the port open again");
    expect_idle_indices(PART);
    cpl_refused = refused_before;
  endtask

  // BURST READ ERRORS
  // A burst of BURST commands on partition 2 whose command at position
  // bad_at answers with an error on one of its beats, while partition 3
  // runs. Commands before it are queued once and in order, CMD_CONS stays
  // at it, and the room of the dropped commands comes back.
  localparam int unsigned BURST = 6;

  // Runs commands through partition 2 until CMD_CONS reaches the index.
  task automatic move_ring_to(input int unsigned p, input int unsigned index);
    int unsigned size;
    int unsigned count;
    size = 1 << sw_cmd_size[p];
    while (sw_cmd_prod[p] != index) begin
      submit(p, (index + size - sw_cmd_prod[p]) % size, count);
      run_traffic('0, 4'(1 << p), 0, 40000);
    end
  endtask

  task automatic burst_read_error(input int unsigned start, input int unsigned bad_at,
                                  input string name);
    localparam int unsigned PART = 2;
    int unsigned     size;
    int unsigned     bad_index;
    int unsigned     count;
    int unsigned     popped_before;
    int unsigned     waited;
    int unsigned     first_cons;
    logic     [31:0] value;
    logic     [63:0] key;
    logic     [ 1:0] resp;
    size = 1 << sw_cmd_size[PART];
    move_ring_to(PART, start);
    axil_read(preg(PART, R_CMD_CONS), value);
    sw_cmd_cons[PART] = int'(value);
    axil_write(R_IRQ_STATUS, 32'h1F);
    axil_write(R_IRQ_ENABLE, IRQ_RING_ERROR);

    pop_hold[PART] = 1'b1;
    popped_before  = fetched[PART];
    first_cons     = sw_cmd_prod[PART];
    bad_index      = (start + bad_at) % size;
    resp           = ($urandom_range(0, 1) != 0) ? RESP_SLVERR : RESP_DECERR;
    key            = (cmd_base(PART) >> 4) + 64'(bad_index * 2 + $urandom_range(0, 1));
    read_error_at[key] = resp;
    fork
      run_traffic(4'b1000, 4'b1000, 10, 200000);
      begin
        submit(PART, BURST, count);
        check(count == BURST, $sformatf("%s: %0d commands submitted", name, count));
        waited = 0;
        do begin
          wait_cycles(20);
          waited += 20;
          axil_read(preg(PART, R_PSTATUS), value);
        end while (!value[0] && waited < 20000);
        check(value[0] && value[2:1] == resp, $sformatf("%s: read error stops the partition", name));
      end
    join
    wait_cycles(2 * max_latency + 100);

    // Commands ahead of the bad one are queued, nothing at or after it.
    check(queued[PART].size() == bad_at, $sformatf("%s: %0d commands queued, expected %0d", name,
                                                   queued[PART].size(), bad_at));
    for (int unsigned i = 0; i < queued[PART].size() && i < bad_at; i++) begin
      check(queued[PART][i] == exp_cmd[PART][i], $sformatf("%s: queued command %0d in ring order",
                                                           name, i));
    end
    expect_reg(preg(PART, R_CMD_CONS), 32'(bad_index), $sformatf("%s: CMD_CONS at the bad command",
                                                                 name));
    expect_reg(R_RING_STOPPED, 32'(1 << PART), $sformatf("%s: RING_STOPPED", name));
    axil_read(R_IRQ_STATUS, value);
    check((value & IRQ_RING_ERROR) != 0 && irq, $sformatf("%s: RING_ERROR interrupt", name));
    check(exp_cmd[3].size() == 0 && exp_cpl[3].size() == 0, $sformatf(
          "%s: partition 3 ran on", name));

    // After RESTART the rest comes once and in order, and the queue fills to
    // its depth, so no room was lost.
    read_error_at.delete(key);
    axil_write(R_IRQ_STATUS, 32'h1F);
    axil_write(preg(PART, R_CTRL), 32'h3);
    submit(PART, CFG.queue_depth - (BURST - bad_at) - bad_at + 1, count);
    waited = 0;
    while (queue_count[PART] != ($clog2(CFG.queue_depth + 1))'(CFG.queue_depth) && waited < 20000)
    begin
      wait_cycles(10);
      waited += 10;
    end
    check(queue_count[PART] == ($clog2(CFG.queue_depth + 1))'(CFG.queue_depth), $sformatf(
          "%s: queue refills to %0d after the restart, holds %0d", name, CFG.queue_depth,
          queue_count[PART]));
    pop_hold[PART] = 1'b0;
    run_traffic('0, 4'(1 << PART), 0, 100000);
    check(fetched[PART] == popped_before + BURST + count, $sformatf(
          "%s: %0d commands popped, expected %0d", name, fetched[PART] - popped_before,
          BURST + count));
    check(first_cons == start, $sformatf("%s: burst started at %0d", name, first_cons));
    expect_idle_indices(PART);
    axil_write(R_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_burst_errors();
    ready_percent       = 80;
    min_latency         = 60;
    max_latency         = 200;
    write_ready_percent = 80;
    min_write_latency   = 60;
    max_write_latency   = 200;
    pop_percent         = 60;
    max_exec            = 30;
    axil_write(preg(2, R_CTRL), 32'h0);
    axil_write(preg(3, R_CTRL), 32'h0);
    ring_setup(2, 4, 4);
    ring_setup(3, 5, 5);
    burst_read_error(0, 0, "first command of a burst");
    burst_read_error(3, 2, "middle command of a burst");
    burst_read_error(8, BURST - 1, "last command of a burst");
    // 13 to 15 and 0 to 2 are two bursts, both in flight when the error comes.
    burst_read_error(13, 3, "first command after the ring wraps");
    burst_read_error(13, 1, "middle command before the wrap, next burst in flight");
    burst_read_error(13, 2, "last command before the wrap");
    check(interleaved_beats > 0, $sformatf("%0d beats of other IDs inside a command",
                                           interleaved_beats));
    check(longest_burst >= BURST / 2, $sformatf("longest read %0d commands", longest_burst));
    ready_percent       = 70;
    min_latency         = 0;
    max_latency         = 8;
    write_ready_percent = 70;
    min_write_latency   = 0;
    max_write_latency   = 8;
    pop_percent         = 50;
    max_exec            = 20;
  endtask

  // LONE PARTITION AT MEMORY LATENCY
  // One partition, reads and write responses after a fixed round trip, and
  // a scheduler that runs one command at a time for a fixed time. Once the
  // first command has arrived the queue must never run dry while the ring
  // holds commands.
  int unsigned starved_cycles;
  bit          starve_watch;

  always @(posedge clk) begin
    if (rst_n && starve_watch && serial_exec && started[0] == 0 && !queue_valid[0]
        && !queue_pop[0] && exp_cmd[0].size() > 0) begin
      starved_cycles++;
    end
  end

  task automatic lone_partition_rate(input int unsigned round_trip, input int unsigned exec,
                                     input int unsigned commands);
    int unsigned     count;
    int unsigned     done_before;
    longint unsigned start;
    ready_percent       = 100;
    min_latency         = round_trip;
    max_latency         = round_trip;
    write_ready_percent = 100;
    min_write_latency   = round_trip;
    max_write_latency   = round_trip;
    fixed_exec          = exec;
    serial_exec         = 1'b1;
    axil_write(preg(0, R_CTRL), 32'h0);
    ring_setup(0, 7, 7);
    done_before = fetched[0];
    submit(0, commands, count);
    while (fetched[0] == done_before) wait_cycles(1);
    start          = $time;
    starved_cycles = 0;
    starve_watch   = 1'b1;
    run_traffic('0, 4'b0001, 0, 200000);
    starve_watch = 1'b0;
    $display("round trip %0d, %0d cycles a command: %0d commands in %0d cycles, queue empty %0d cycles",
             round_trip, exec, commands, ($time - start) / (2 * CLK_HALF), starved_cycles);
    check(starved_cycles == 0, $sformatf(
          "round trip %0d, %0d cycles a command: the queue ran dry for %0d cycles", round_trip,
          exec, starved_cycles));
    expect_idle_indices(0);
    fixed_exec  = 0;
    serial_exec = 1'b0;
  endtask

  task automatic test_lone_partition();
    lone_partition_rate(200, 45, 100);
    lone_partition_rate(200, 100, 40);
    ready_percent       = 70;
    min_latency         = 0;
    max_latency         = 8;
    write_ready_percent = 70;
    min_write_latency   = 0;
    max_write_latency   = 8;
  endtask

  // MAIN
  initial begin
    passed              = 0;
    failed              = 0;
    protocol_errors     = 0;
    held_violations     = 0;
    cpl_refused         = 0;
    ar_count            = 0;
    aw_count            = 0;
    map_answers         = 0;
    ready_percent       = 70;
    max_latency         = 8;
    write_ready_percent = 70;
    max_write_latency   = 8;
    pop_percent         = 50;
    max_exec            = 20;
    cpl_pick            = 0;
    fixed_exec          = 0;
    serial_exec         = 1'b0;
    min_latency         = 0;
    min_write_latency   = 0;
    cycle_count         = 0;
    most_open_reads     = 0;
    interleaved_beats   = 0;
    longest_burst       = 0;
    longest_write       = 0;
    last_beat_id        = -1;
    bresp_time          = 0;
    bresp_hold          = 1'b0;
    hold_cpl            = 1'b0;
    credit_watch        = 1'b0;
    credit_ignore       = 1'b0;
    map_answer_time     = 0;
    axil_busy           = 1'b0;
    init_done           = 1'b0;
    s_axil_awvalid      = 1'b0;
    s_axil_awaddr       = '0;
    s_axil_wvalid       = 1'b0;
    s_axil_wdata        = '0;
    s_axil_wstrb        = '0;
    s_axil_bready       = 1'b0;
    s_axil_arvalid      = 1'b0;
    s_axil_araddr       = '0;
    s_axil_rready       = 1'b0;
    for (int unsigned v = 0; v < CFG.vrfs; v++) begin
      map_model[v] = '0;
      map_busy[v]  = 1'b0;
    end
    for (int unsigned p = 0; p < P; p++) begin
      sw_cmd_size[p] = 1;
      sw_cpl_size[p] = 1;
      sw_seq[p]      = 0;
      fetched[p]     = 0;
      completed[p]   = 0;
      accepted[p]    = 0;
      written[p]     = 0;
      consumed[p]    = 0;
      aw_to[p]       = 0;
      pop_hold[p]    = 1'b0;
      failed_write_index[p] = -1;
    end
    claim_violations = 0;
    vrf_use_errors   = 0;
    reset_sync_errors = 0;
    watch_read_addr  = '1;
    watch_reads      = 0;
    watch_write_addr = '1;
    watch_writes     = 0;

    rst_n            = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    $display("%0t: test_reset_values", $time);
    test_reset_values();
    $display("%0t: test_register_access", $time);
    test_register_access();
    $display("%0t: test_ecc_registers", $time);
    test_ecc_registers();
    $display("%0t: test_maint_registers", $time);
    test_maint_registers();
    $display("%0t: test_account_registers", $time);
    test_account_registers();
    $display("%0t: test_round_robin", $time);
    test_round_robin();
    $display("%0t: test_write_order", $time);
    test_write_order();
    $display("%0t: test_map", $time);
    test_map();
    $display("%0t: test_init_and_wrap", $time);
    test_init_and_wrap();
    $display("%0t: test_full_cpl_ring", $time);
    test_full_cpl_ring();
    $display("%0t: test_read_error, last beat", $time);
    test_read_error(1);
    $display("%0t: test_read_error, first beat", $time);
    test_read_error(0);
    $display("%0t: test_write_error", $time);
    test_write_error();
    $display("%0t: test_enable_reset", $time);
    test_enable_reset();
    $display("%0t: test_random_traffic", $time);
    test_random_traffic();
    $display("%0t: test_reset_mid_traffic", $time);
    test_reset_mid_traffic();
    $display("%0t: test_cpl_consumed_early", $time);
    test_cpl_consumed_early();
    $display("%0t: test_cpl_skid", $time);
    test_cpl_skid();
    $display("%0t: test_burst_errors", $time);
    test_burst_errors();
    $display("%0t: test_lone_partition", $time);
    test_lone_partition();

    check(protocol_errors == 0, $sformatf("%0d memory-side protocol errors", protocol_errors));
    check(held_violations == 0, "no write response while a map write waits");
    check(claim_violations == 0, "completions held never exceed the free ring places");
    check(vrf_use_errors == 0, "queue VRF use matches the queued commands");
    check(reset_sync_errors == 0, "reset synchronizer asserts at once and releases on the second edge");
    check(cpl_refused == 0, $sformatf("completion refused in %0d cycles with credit", cpl_refused));
    $display("fetched %p, completed %p, AR %0d, AW %0d, longest read %0d commands, longest write %0d, most reads open %0d",
             fetched, completed, ar_count, aw_count, longest_burst, longest_write,
             most_open_reads);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("host unit test failed");
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("FAIL: time-out after %0d cycles", TIMEOUT_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $error("host unit test timed out");
    $finish;
  end

endmodule
