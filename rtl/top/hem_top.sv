// Hematite-LPM longest-prefix-match engine with two lookup lanes.
module hem_top
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter type req_t = hem_req_t,
    parameter type rsp_t = hem_rsp_t,
    parameter int unsigned AXIL_ADDR_W = 16,
    parameter int unsigned AXI_ID_W = 4
) (
    input logic clk,
    input logic rst_n,

    // LOOKUP LANES
    input  logic [1:0] req_valid_i,
    output logic [1:0] req_ready_o,
    input  req_t [1:0] req_i,
    output logic [1:0] rsp_valid_o,
    output rsp_t [1:0] rsp_o,

    // REGISTERS
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // RING MANAGER
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [        63:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [       127:0] m_axi_wdata,
    output logic [        15:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [        63:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [AXI_ID_W-1:0] m_axi_rid,
    input  logic [       127:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,

    output logic irq_o
);

  localparam int unsigned P = CFG.partitions;
  localparam int unsigned SLOT_W = $clog2(CFG.frame_len);
  localparam int unsigned CTR_W = CFG.counter_w;

  // RESET AND FRAME
  logic              rst_sync_n;
  logic [SLOT_W-1:0] slot;
  logic              seq_init_done;
  logic              alloc_init_done;
  logic              init_done;

  hem_reset_sync u_reset_sync (
      .clk(clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  hem_frame #(
      .CFG(CFG)
  ) u_frame (
      .clk   (clk),
      .rst_n (rst_sync_n),
      .slot_o(slot)
  );

  assign init_done = seq_init_done && alloc_init_done;

  // MAINTENANCE SEQUENCER
  logic                                             wave_valid;
  logic                                             wave_soon;
  logic                                             wave_ready;
  hem_wave_t                                        wave;
  logic             [WAVE_ID_W-1:0]                 wave_id;
  logic                                             wave_done;
  logic             [WAVE_ID_W-1:0]                 wave_done_id;
  logic                                             scrub_valid;
  logic                                             scrub_ready;
  hem_wave_t                                        scrub_wave;
  logic             [          7:0]                 scrub_period;
  logic             [  CHUNK_W-1:0]                 walk_chunk;
  logic                                             engine_wave_valid;
  logic                                             engine_wave_soon;
  logic                                             engine_wave_ready;
  hem_wave_t                                        engine_wave;
  logic                                             scrub_done;
  hem_probe_t       [          1:0]                 probe;
  hem_mnt_root_t                                    mnt_root;
  hem_mnt_default_t                                 mnt_default;
  hem_mnt_node_t    [          1:0][MAX_STAGES-1:0] mnt_node;
  hem_mnt_ovf_t                                     mnt_ovf;
  hem_ovf_probe_t                                   ovf_probe;

  hem_maint_seq #(
      .CFG(CFG)
  ) u_maint_seq (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .slot_i        (slot),
      .init_done_o   (seq_init_done),
      .wave_valid_i  (wave_valid),
      .wave_soon_i   (wave_soon),
      .wave_ready_o  (wave_ready),
      .wave_i        (wave),
      .wave_id_o     (wave_id),
      .wave_done_o   (wave_done),
      .wave_done_id_o(wave_done_id),
      .scrub_valid_i (scrub_valid),
      .scrub_ready_o (scrub_ready),
      .scrub_wave_i  (scrub_wave),
      .scrub_period_i(scrub_period),
      .scrub_done_o  (scrub_done),
      .probe_o       (probe),
      .mnt_root_o    (mnt_root),
      .mnt_default_o (mnt_default),
      .mnt_node_o    (mnt_node),
      .mnt_ovf_o     (mnt_ovf),
      .ovf_probe_o   (ovf_probe)
  );

  // LANES
  hem_ovf_query_t     [      1:0]                                 ovf_query;
  hem_ovf_result_t    [      1:0]                                 ovf_result;
  hem_tap_root_t      [      1:0]                                 tap_root;
  hem_tap_default_t   [      1:0]                                 tap_default;
  hem_tap_node_t      [      1:0][           1:0][MAX_STAGES-1:0] tap_node;
  hem_probe_rsp_t     [      1:0]                                 probe_rsp;
  hem_ovf_probe_rsp_t                                             ovf_probe_rsp;
  logic                                                           ctr_valid;
  logic               [VRF_W-1:0]                                 ctr_vrf;
  logic                                                           ctr_clear;
  logic               [      1:0]                                 ctr_done;
  logic               [      1:0][     CTR_W-1:0]                 ctr_hit;
  logic               [      1:0][     CTR_W-1:0]                 ctr_miss;
  logic               [      1:0][     CTR_W-1:0]                 ctr_error;
  hem_ecc_event_t     [      1:0][ECC_EVENTS-1:0]                 ecc_event;
  hem_ecc_event_t     [      3:0]                                 update_ecc_event;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    hem_lane #(
        .CFG  (CFG),
        .req_t(req_t),
        .rsp_t(rsp_t)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .slot_i       (slot),
        .init_done_i  (init_done),
        .req_valid_i  (req_valid_i[lane]),
        .req_ready_o  (req_ready_o[lane]),
        .req_i        (req_i[lane]),
        .rsp_valid_o  (rsp_valid_o[lane]),
        .rsp_o        (rsp_o[lane]),
        .probe_i      (probe[lane]),
        .probe_rsp_o  (probe_rsp[lane]),
        .mnt_root_i   (mnt_root),
        .tap_root_o   (tap_root[lane]),
        .mnt_default_i(mnt_default),
        .tap_default_o(tap_default[lane]),
        .mnt_node_i   (mnt_node),
        .tap_node_o   (tap_node[lane]),
        .ovf_query_o  (ovf_query[lane]),
        .ovf_result_i (ovf_result[lane]),
        .ctr_valid_i  (ctr_valid),
        .ctr_vrf_i    (ctr_vrf),
        .ctr_clear_i  (ctr_clear),
        .ctr_done_o   (ctr_done[lane]),
        .ctr_hit_o    (ctr_hit[lane]),
        .ctr_miss_o   (ctr_miss[lane]),
        .ctr_error_o  (ctr_error[lane]),
        .ecc_event_o  (ecc_event[lane])
    );
  end

  // LOOKUP-PATH ECC
  hem_ecc_log_t                   ecc_log;
  logic         [ECC_COUNT_W-1:0] ecc_corrected;
  logic         [ECC_COUNT_W-1:0] ecc_uncorrectable;
  logic                           ecc_error_event;
  logic                           ecc_log_clear;
  logic                           ecc_corrected_clear;
  logic                           ecc_uncorrectable_clear;

  hem_ecc_log u_ecc_log (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .event_i              (ecc_event),
      .update_event_i       (update_ecc_event),
      .log_clear_i          (ecc_log_clear),
      .corrected_clear_i    (ecc_corrected_clear),
      .uncorrectable_clear_i(ecc_uncorrectable_clear),
      .log_o                (ecc_log),
      .corrected_o          (ecc_corrected),
      .uncorrectable_o      (ecc_uncorrectable),
      .uncorrectable_event_o(ecc_error_event)
  );

  hem_ovf_table #(
      .CFG(CFG)
  ) u_ovf_table (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .query_i    (ovf_query),
      .result_o   (ovf_result),
      .mnt_i      (mnt_ovf),
      .probe_i    (ovf_probe),
      .probe_rsp_o(ovf_probe_rsp)
  );

  // HOST INTERFACE
  hem_ring_cfg_t    [           P-1:0]               ring_cfg;
  logic             [           P-1:0]               ring_restart;
  hem_ring_status_t [           P-1:0]               ring_status;
  logic             [           P-1:0][WEIGHT_W-1:0] weight;
  logic             [    WEIGHT_W-1:0]               max_weight;
  hem_map_req_t                                      map_wr;
  hem_map_rsp_t                                      map_wr_rsp;
  hem_map_req_t                                      map_rd;
  hem_map_rsp_t                                      map_rd_rsp;
  logic                                              scrub_enable;
  logic                                              scrub_clear;
  logic             [            31:0]               scrub_corrected;
  logic             [            31:0]               scrub_uncorrectable;
  logic             [            31:0]               scrub_lost;
  logic             [            31:0]               scrub_dropped;
  logic             [            31:0]               scrub_passes;
  logic             [            31:0]               scrub_pass_frames;
  logic             [            31:0]               scrub_log;
  logic                                              scrub_event;
  logic             [       VRF_W-1:0]               fault_select;
  logic                                              fault_selected;
  logic             [         VRF_W:0]               fault_count;
  hem_vrf_use_t                                      fault_event;
  hem_vrf_use_t                                      fault_clear;
  logic             [      PART_W-1:0]               acct_partition;
  logic             [     CLASS_W-1:0]               acct_class;
  logic                                              acct_write_valid;
  logic                                              acct_write_cap;
  logic             [ALLOC_WORD_W-1:0]               acct_write_value;
  logic                                              acct_write_done;
  logic                                              acct_write_refused;
  logic             [ALLOC_WORD_W-1:0]               acct_reservation;
  logic             [ALLOC_WORD_W-1:0]               acct_cap;
  logic             [ALLOC_WORD_W-1:0]               acct_used;
  logic             [ALLOC_WORD_W-1:0]               class_free;
  logic             [ALLOC_WORD_W-1:0]               class_deferred;

  hem_host_regs #(
      .CFG   (CFG),
      .ADDR_W(AXIL_ADDR_W),
      .ACCT_W(ALLOC_WORD_W)
  ) u_host_regs (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .s_axil_awvalid           (s_axil_awvalid),
      .s_axil_awready           (s_axil_awready),
      .s_axil_awaddr            (s_axil_awaddr),
      .s_axil_awprot            (s_axil_awprot),
      .s_axil_wvalid            (s_axil_wvalid),
      .s_axil_wready            (s_axil_wready),
      .s_axil_wdata             (s_axil_wdata),
      .s_axil_wstrb             (s_axil_wstrb),
      .s_axil_bvalid            (s_axil_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_bresp             (s_axil_bresp),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_arprot            (s_axil_arprot),
      .s_axil_rvalid            (s_axil_rvalid),
      .s_axil_rready            (s_axil_rready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .init_done_i              (init_done),
      .ring_cfg_o               (ring_cfg),
      .ring_restart_o           (ring_restart),
      .ring_status_i            (ring_status),
      .weight_o                 (weight),
      .max_weight_o             (max_weight),
      .map_wr_o                 (map_wr),
      .map_wr_i                 (map_wr_rsp),
      .map_rd_o                 (map_rd),
      .map_rd_i                 (map_rd_rsp),
      .scrub_enable_o           (scrub_enable),
      .scrub_clear_o            (scrub_clear),
      .scrub_corrected_i        (scrub_corrected),
      .scrub_uncorrectable_i    (scrub_uncorrectable),
      .scrub_lost_i             (scrub_lost),
      .scrub_dropped_i          (scrub_dropped),
      .scrub_passes_i           (scrub_passes),
      .scrub_pass_frames_i      (scrub_pass_frames),
      .scrub_log_i              (scrub_log),
      .scrub_event_i            (scrub_event),
      .ctr_valid_o              (ctr_valid),
      .ctr_vrf_o                (ctr_vrf),
      .ctr_clear_o              (ctr_clear),
      .ctr_done_i               (ctr_done),
      .ctr_hit_i                (ctr_hit),
      .ctr_miss_i               (ctr_miss),
      .ctr_error_i              (ctr_error),
      .ecc_log_i                (ecc_log),
      .ecc_corrected_i          (ecc_corrected),
      .ecc_uncorrectable_i      (ecc_uncorrectable),
      .ecc_error_event_i        (ecc_error_event),
      .ecc_log_clear_o          (ecc_log_clear),
      .ecc_corrected_clear_o    (ecc_corrected_clear),
      .ecc_uncorrectable_clear_o(ecc_uncorrectable_clear),
      .fault_select_o           (fault_select),
      .fault_selected_i         (fault_selected),
      .fault_count_i            (fault_count),
      .fault_event_i            (fault_event),
      .fault_clear_o            (fault_clear),
      .scrub_period_o           (scrub_period),
      .walk_chunk_o             (walk_chunk),
      .acct_partition_o         (acct_partition),
      .acct_class_o             (acct_class),
      .acct_write_valid_o       (acct_write_valid),
      .acct_write_cap_o         (acct_write_cap),
      .acct_write_value_o       (acct_write_value),
      .acct_write_done_i        (acct_write_done),
      .acct_write_refused_i     (acct_write_refused),
      .acct_reservation_i       (acct_reservation),
      .acct_cap_i               (acct_cap),
      .acct_used_i              (acct_used),
      .class_free_i             (class_free),
      .class_deferred_i         (class_deferred),
      .irq_o                    (irq_o)
  );

  logic         [P-1:0]                      queue_push;
  hem_cmd_t                                  queue_push_cmd;
  logic         [P-1:0][$clog2(CFG.queue_depth+1)-1:0] queue_count;
  logic         [P-1:0]                      queue_valid;
  hem_cmd_t     [P-1:0]                      queue_head;
  logic         [P-1:0]                      queue_pop;
  hem_vrf_use_t [P-1:0][CFG.queue_depth-1:0] queue_vrf;
  logic                                      cpl_valid;
  logic                                      cpl_ready;
  hem_cpl_req_t                              cpl;
  logic         [P-1:0][     RING_IDX_W-1:0] cpl_free;

  hem_ring_engine #(
      .CFG (CFG),
      .ID_W(AXI_ID_W)
  ) u_ring_engine (
      .clk           (clk),
      .rst_n         (rst_sync_n),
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
      .rst_n     (rst_sync_n),
      .push_i    (queue_push),
      .push_cmd_i(queue_push_cmd),
      .count_o   (queue_count),
      .valid_o   (queue_valid),
      .head_o    (queue_head),
      .pop_i     (queue_pop),
      .vrf_use_o (queue_vrf)
  );

  // UPDATE SCHEDULER
  logic                 grant_valid;
  logic                 grant_ready;
  hem_grant_t           grant;
  logic                 step_valid;
  hem_step_t            step;
  hem_vrf_use_t [P-1:0] suspended_vrf;
  logic                 others_wait;

  hem_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .queue_valid_i  (queue_valid),
      .queue_head_i   (queue_head),
      .queue_pop_o    (queue_pop),
      .weight_i       (weight),
      .max_weight_i   (max_weight),
      .cpl_free_i     (cpl_free),
      .cpl_valid_i    (cpl_valid && cpl_ready),
      .cpl_partition_i(cpl.partition),
      .grant_valid_o  (grant_valid),
      .grant_ready_i  (grant_ready),
      .grant_o        (grant),
      .step_valid_i   (step_valid),
      .step_i         (step),
      .others_wait_o  (others_wait),
      .suspended_vrf_o(suspended_vrf)
  );

  // NODE ALLOCATOR
  logic                       adm_valid;
  hem_adm_req_t               adm;
  logic                       adm_done;
  hem_adm_rsp_t               adm_rsp;
  logic                       adm_release;
  logic                       pop_valid;
  logic         [CLASS_W-1:0] pop_class;
  logic                       pop_done;
  logic         [  PTR_W-1:0] pop_ptr;
  logic                       free_valid;
  logic                       free_ready;
  hem_free_t                  free;

  hem_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .init_done_o         (alloc_init_done),
      .adm_valid_i         (adm_valid),
      .adm_i               (adm),
      .adm_done_o          (adm_done),
      .adm_rsp_o           (adm_rsp),
      .adm_release_i       (adm_release),
      .pop_valid_i         (pop_valid),
      .pop_class_i         (pop_class),
      .pop_done_o          (pop_done),
      .pop_ptr_o           (pop_ptr),
      .free_valid_i        (free_valid),
      .free_ready_o        (free_ready),
      .free_i              (free),
      .acct_partition_i    (acct_partition),
      .acct_class_i        (acct_class),
      .acct_write_valid_i  (acct_write_valid),
      .acct_write_cap_i    (acct_write_cap),
      .acct_write_value_i  (acct_write_value),
      .acct_write_done_o   (acct_write_done),
      .acct_write_refused_o(acct_write_refused),
      .acct_reservation_o  (acct_reservation),
      .acct_cap_o          (acct_cap),
      .acct_used_o         (acct_used),
      .class_free_o        (class_free),
      .class_deferred_o    (class_deferred)
  );

  // VRF MAP
  hem_map_req_t     part_query;
  hem_map_rsp_t     part_answer;
  hem_route_delta_t route_delta;
  hem_vrf_use_t     engine_vrf;
  hem_vrf_use_t     fault_set;

  hem_vrf_map #(
      .CFG(CFG)
  ) u_vrf_map (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .map_wr_i        (map_wr),
      .map_wr_o        (map_wr_rsp),
      .map_rd_i        (map_rd),
      .map_rd_o        (map_rd_rsp),
      .part_query_i    (part_query),
      .part_answer_o   (part_answer),
      .route_delta_i   (route_delta),
      .init_done_i     (init_done),
      .mnt_root_i      (mnt_root),
      .queue_vrf_i     (queue_vrf),
      .suspended_vrf_i (suspended_vrf),
      .engine_vrf_i    (engine_vrf),
      .fault_set_i     (fault_set),
      .fault_clear_i   (fault_clear),
      .fault_select_i  (fault_select),
      .fault_selected_o(fault_selected),
      .fault_count_o   (fault_count),
      .fault_event_o   (fault_event)
  );

  // TREE UPDATE ENGINE
  logic          walk_valid;
  logic          walk_ready;
  hem_walk_req_t walk;
  logic          walk_done;
  hem_walk_rsp_t walk_rsp;

  hem_tree_engine #(
      .CFG(CFG)
  ) u_tree_engine (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .slot_i         (slot),
      .grant_valid_i  (grant_valid),
      .grant_ready_o  (grant_ready),
      .grant_i        (grant),
      .step_valid_o   (step_valid),
      .step_o         (step),
      .cpl_valid_o    (cpl_valid),
      .cpl_ready_i    (cpl_ready),
      .cpl_o          (cpl),
      .part_query_o   (part_query),
      .part_answer_i  (part_answer),
      .route_delta_o  (route_delta),
      .engine_vrf_o   (engine_vrf),
      .adm_valid_o    (adm_valid),
      .adm_o          (adm),
      .adm_done_i     (adm_done),
      .adm_rsp_i      (adm_rsp),
      .adm_release_o  (adm_release),
      .pop_valid_o    (pop_valid),
      .pop_class_o    (pop_class),
      .pop_done_i     (pop_done),
      .pop_ptr_i      (pop_ptr),
      .free_valid_o   (free_valid),
      .free_ready_i   (free_ready),
      .free_o         (free),
      .wave_valid_o   (engine_wave_valid),
      .wave_soon_o    (engine_wave_soon),
      .wave_ready_i   (engine_wave_ready),
      .wave_o         (engine_wave),
      .wave_id_i      (wave_id),
      .wave_done_i    (wave_done),
      .wave_done_id_i (wave_done_id),
      .tap_root_i     (tap_root),
      .tap_default_i  (tap_default),
      .tap_node_i     (tap_node),
      .probe_rsp_i    (probe_rsp),
      .ovf_probe_rsp_i(ovf_probe_rsp),
      .walk_valid_o   (walk_valid),
      .walk_ready_i   (walk_ready),
      .walk_o         (walk),
      .walk_done_i    (walk_done),
      .walk_rsp_i     (walk_rsp),
      .fault_o        (fault_set),
      .ecc_event_o    (update_ecc_event[1:0])
  );

  // RANGE WALK
  logic      walk_busy;
  logic      walk_wave_valid;
  logic      walk_wave_soon;
  logic      walk_wave_soon_unless_wait;
  hem_wave_t walk_wave;

  hem_range_walk #(
      .CFG(CFG)
  ) u_range_walk (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .slot_i                 (slot),
      .chunk_frames_i         (walk_chunk),
      .others_wait_i          (others_wait),
      .walk_valid_i           (walk_valid),
      .walk_ready_o           (walk_ready),
      .walk_i                 (walk),
      .walk_done_o            (walk_done),
      .walk_rsp_o             (walk_rsp),
      .busy_o                 (walk_busy),
      .wave_valid_o           (walk_wave_valid),
      .wave_soon_o            (walk_wave_soon),
      .wave_soon_unless_wait_o(walk_wave_soon_unless_wait),
      .wave_ready_i           (wave_ready),
      .wave_o                 (walk_wave),
      .wave_id_i              (wave_id),
      .wave_done_i            (wave_done),
      .wave_done_id_i         (wave_done_id),
      .tap_root_i             (tap_root),
      .tap_node_i             (tap_node),
      .probe_rsp_i            (probe_rsp),
      .ecc_event_o            (update_ecc_event[3:2])
  );

  // WAVE SELECT
  // The walk's waves go to the sequencer from its acceptance to its done
  // pulse, and the engine's at all other times. The scrubber's write
  // detection watches the selected waves, so it sees both. The walk's offer
  // hint comes from its registers and is completed here with the sequencer's
  // ready and the scheduler's others_wait, both registers, so that no path
  // runs through the walk from an input to the hint.
  assign wave_valid = walk_busy ? walk_wave_valid : engine_wave_valid;
  assign wave_soon = walk_busy ? walk_wave_soon || (walk_wave_valid && !wave_ready)
      || (walk_wave_soon_unless_wait && !others_wait) : engine_wave_soon;
  assign wave = walk_busy ? walk_wave : engine_wave;
  assign engine_wave_ready = !walk_busy && wave_ready;

  // SCRUBBER
  hem_scrub #(
      .CFG(CFG)
  ) u_scrub (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .slot_i         (slot),
      .init_done_i    (init_done),
      .enable_i       (scrub_enable),
      .clear_i        (scrub_clear),
      .scrub_valid_o  (scrub_valid),
      .scrub_ready_i  (scrub_ready),
      .scrub_wave_o   (scrub_wave),
      .wave_id_i      (wave_id),
      .scrub_done_i   (scrub_done),
      .done_id_i      (wave_done_id),
      .engine_valid_i (wave_valid),
      .engine_ready_i (wave_ready),
      .engine_wave_i  (wave),
      .tap_root_i     (tap_root),
      .tap_default_i  (tap_default),
      .tap_node_i     (tap_node),
      .corrected_o    (scrub_corrected),
      .uncorrectable_o(scrub_uncorrectable),
      .lost_o         (scrub_lost),
      .dropped_o      (scrub_dropped),
      .passes_o       (scrub_passes),
      .pass_frames_o  (scrub_pass_frames),
      .log_o          (scrub_log),
      .lost_event_o   (scrub_event)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_sync_n) walk_valid |-> !engine_wave_valid)
  else $error("walk offered with an engine wave pending");

  assert property (@(posedge clk) disable iff (!rst_sync_n) walk_busy |-> !engine_wave_ready)
  else $error("engine wave taken during a walk");

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane_assert
    assert property (@(posedge clk) disable iff (!rst_sync_n) !init_done |-> !req_ready_o[lane])
    else $error("lane %0d ready before init done", lane);

    assert property (@(posedge clk) disable iff (!rst_sync_n) slot == '0 |-> !req_ready_o[lane])
    else $error("lane %0d ready in the reserved slot", lane);
  end
`endif

endmodule
