// Register file on the AXI4-Lite subordinate port.
module hem_host_regs
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    // The package also declares an ADDR_W (tree endpoint width). The top
    // sets this parameter by name, so it keeps its name.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned ADDR_W = 16,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned ACCT_W = 17,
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
    output logic             [   FRAMES_W-1:0]               walk_chunk_o,
    output logic             [     PART_W-1:0]               acct_partition_o,
    output logic             [    CLASS_W-1:0]               acct_class_o,
    output logic                                             acct_write_valid_o,
    output logic                                             acct_write_cap_o,
    output logic             [           31:0]               acct_write_value_o,
    input  logic                                             acct_write_done_i,
    input  logic                                             acct_write_refused_i,
    input  logic             [     ACCT_W-1:0]               acct_reservation_i,
    input  logic             [     ACCT_W-1:0]               acct_cap_i,
    input  logic             [     ACCT_W-1:0]               acct_used_i,
    input  logic             [     ACCT_W-1:0]               class_free_i,
    input  logic             [     ACCT_W-1:0]               class_deferred_i,
    output logic                                             irq_o
);

  // REGISTER MAP
  localparam logic [31:0] BLOCK_ID = 32'h48454D01;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned IRQ_W = 7;
  localparam int unsigned GLOBAL_OFF_W = 8;
  localparam int unsigned PART_OFF_W = 6;
  localparam int unsigned PART_IDX_W = (P > 1) ? $clog2(P) : 1;
  localparam int unsigned PART_BLOCK_W = ADDR_W - PART_OFF_W;
  localparam logic [PART_BLOCK_W-1:0] PART_BLOCK_FIRST = PART_BLOCK_W'(4);  // 0x100 / 0x40

  localparam logic [GLOBAL_OFF_W-1:0] REG_ID = 8'h00;
  localparam logic [GLOBAL_OFF_W-1:0] REG_VRFS = 8'h04;
  localparam logic [GLOBAL_OFF_W-1:0] REG_PARTITIONS = 8'h08;
  localparam logic [GLOBAL_OFF_W-1:0] REG_STATUS = 8'h0C;
  localparam logic [GLOBAL_OFF_W-1:0] REG_IRQ_STATUS = 8'h10;
  localparam logic [GLOBAL_OFF_W-1:0] REG_IRQ_ENABLE = 8'h14;
  localparam logic [GLOBAL_OFF_W-1:0] REG_MAX_WEIGHT = 8'h18;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_PERIOD = 8'h1C;
  localparam logic [GLOBAL_OFF_W-1:0] REG_MAP_VRF = 8'h20;
  localparam logic [GLOBAL_OFF_W-1:0] REG_MAP_PARTITION = 8'h24;
  localparam logic [GLOBAL_OFF_W-1:0] REG_MAP_STATUS = 8'h28;
  localparam logic [GLOBAL_OFF_W-1:0] REG_RING_STOPPED = 8'h2C;

  localparam logic [GLOBAL_OFF_W-1:0] REG_ECC_LOG_STATUS = 8'h60;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ECC_LOG_WORD = 8'h64;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ECC_LOG_SYNDROME = 8'h68;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ECC_CORRECTED = 8'h6C;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ECC_UNCORRECTABLE = 8'h70;
  localparam logic [GLOBAL_OFF_W-1:0] REG_FAULT_VRF = 8'h74;
  localparam logic [GLOBAL_OFF_W-1:0] REG_FAULT_STATUS = 8'h78;
  localparam logic [GLOBAL_OFF_W-1:0] REG_FAULT_LAST = 8'h7C;
  // ACCOUNT REGISTERS
  localparam logic [GLOBAL_OFF_W-1:0] REG_ACCT_SELECT = 8'h40;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ACCT_RESERVATION = 8'h44;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ACCT_CAP = 8'h48;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ACCT_USED = 8'h4C;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CLASS_FREE = 8'h50;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CLASS_DEFERRED = 8'h54;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ACCT_STATUS = 8'h58;
  localparam int unsigned ACCT_CLASS_LSB = 8;

  localparam logic [PART_OFF_W-1:0] REG_CMD_BASE_LO = 6'h00;
  localparam logic [PART_OFF_W-1:0] REG_CMD_BASE_HI = 6'h04;
  localparam logic [PART_OFF_W-1:0] REG_CMD_SIZE = 6'h08;
  localparam logic [PART_OFF_W-1:0] REG_CMD_PROD = 6'h0C;
  localparam logic [PART_OFF_W-1:0] REG_CMD_CONS = 6'h10;
  localparam logic [PART_OFF_W-1:0] REG_CPL_BASE_LO = 6'h14;
  localparam logic [PART_OFF_W-1:0] REG_CPL_BASE_HI = 6'h18;
  localparam logic [PART_OFF_W-1:0] REG_CPL_SIZE = 6'h1C;
  localparam logic [PART_OFF_W-1:0] REG_CPL_PROD = 6'h20;
  localparam logic [PART_OFF_W-1:0] REG_CPL_CONS = 6'h24;
  localparam logic [PART_OFF_W-1:0] REG_WEIGHT = 6'h28;
  localparam logic [PART_OFF_W-1:0] REG_CTRL = 6'h2C;
  localparam logic [PART_OFF_W-1:0] REG_PART_STATUS = 6'h30;

  // IRQ bits
  localparam int unsigned IRQ_CPL = 0;
  localparam int unsigned IRQ_RING_ERROR = 1;
  localparam int unsigned IRQ_MAP_REFUSED = 2;
  localparam int unsigned IRQ_ECC = 3;
  localparam int unsigned IRQ_RESV_REFUSED = 4;
  localparam int unsigned IRQ_SCRUB = 5;
  localparam int unsigned IRQ_FAULT = 6;

  localparam int unsigned CMD_ALIGN_W = 5;  // 32-byte commands
  localparam int unsigned CPL_ALIGN_W = 4;  // 16-byte completions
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

  function automatic logic [WORD_W-1:0] merge_bytes(
      logic [WORD_W-1:0] old_value, logic [WORD_W-1:0] new_value, logic [3:0] strobe);
    logic [WORD_W-1:0] result;
    for (int unsigned b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // PORT OPEN
  // Readies come from a flop so that no channel accepts while in reset.
  logic open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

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
  logic         [ VRF_W-1:0] map_vrf_q;
  logic                      ctr_write;
  logic                      ctr_valid_q;
  logic                      ctr_answer;
  logic                      acct_write;
  logic                      acct_wr_valid_q;
  logic                      acct_wr_cap_q;
  logic         [WORD_W-1:0] acct_wr_value_q;

  assign s_axil_awready = open_q && !aw_held_q;
  assign s_axil_wready = open_q && !w_held_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = RESP_OKAY;

  assign write_decode = decode(aw_addr_q[ADDR_W-1:2]);
  assign write_go = aw_held_q && w_held_q && !bvalid_q && !map_wr_q.valid && !ctr_valid_q
      && !acct_wr_valid_q;
  assign map_write    = write_decode.global_hit && write_decode.global_offset == REG_MAP_PARTITION
      && w_strb_q[0];
  assign acct_write   = write_decode.global_hit && (write_decode.global_offset == REG_ACCT_RESERVATION
      || write_decode.global_offset == REG_ACCT_CAP);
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
        map_wr_q.vrf       <= map_vrf_q;
        map_wr_q.partition <= w_data_q[PART_W-1:0];
      end else if (map_wr_q.valid && map_wr_i.valid) begin
        map_wr_q.valid <= 1'b0;
      end

      if ((write_go && !map_write && !ctr_write && !acct_write) || (map_wr_q.valid && map_wr_i.valid)
          || (acct_wr_valid_q && acct_write_done_i) || ctr_answer) begin
        bvalid_q <= 1'b1;
      end else if (write_done) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign map_wr_o = map_wr_q;

  // The response to a reservation or cap write waits for the allocator's
  // answer, which may refuse it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acct_wr_valid_q <= 1'b0;
      acct_wr_cap_q   <= 1'b0;
      acct_wr_value_q <= '0;
    end else if (write_go && acct_write) begin
      acct_wr_valid_q <= 1'b1;
      acct_wr_cap_q <= write_decode.global_offset == REG_ACCT_CAP;
      acct_wr_value_q <= merge_bytes(
          WORD_W'(write_decode.global_offset == REG_ACCT_CAP ? acct_cap_i : acct_reservation_i),
          w_data_q,
          w_strb_q
      );
    end else if (acct_write_done_i) begin
      acct_wr_valid_q <= 1'b0;
    end
  end

  assign acct_write_valid_o = acct_wr_valid_q;
  assign acct_write_cap_o   = acct_wr_cap_q;
  assign acct_write_value_o = acct_wr_value_q;

  // GLOBAL REGISTERS
  logic [   IRQ_W-1:0] irq_status_q;
  logic [   IRQ_W-1:0] irq_enable_q;
  logic [WEIGHT_W-1:0] max_weight_q;
  logic [         7:0] scrub_period_q;
  logic                map_refused_q;
  logic [   VRF_W-1:0] fault_vrf_q;
  logic [   IRQ_W-1:0] irq_set;
  logic [   IRQ_W-1:0] irq_clear;
  logic                global_write;
  logic [  WORD_W-1:0] global_old;
  logic [  WORD_W-1:0] global_new;
  logic                map_answer;
  logic                acct_answer;
  logic [  PART_W-1:0] acct_partition_q;
  logic [ CLASS_W-1:0] acct_class_q;
  logic                acct_refused_q;
  logic                cpl_any;
  logic                error_any;

  always_comb begin
    cpl_any   = 1'b0;
    error_any = 1'b0;
    for (int unsigned p = 0; p < P; p++) begin
      cpl_any   = cpl_any || ring_status_i[p].cpl_event;
      error_any = error_any || ring_status_i[p].error_event;
    end
  end

  assign map_answer = map_wr_q.valid && map_wr_i.valid;
  assign global_write = write_go && !map_write && !ctr_write && !acct_write
      && write_decode.global_hit;

  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_CPL]          = cpl_any;
    irq_set[IRQ_RING_ERROR]   = error_any;
    irq_set[IRQ_MAP_REFUSED]  = map_answer && !map_wr_i.ok;
    irq_set[IRQ_ECC]          = ecc_error_event_i;
    irq_set[IRQ_RESV_REFUSED] = acct_answer && acct_write_refused_i;
    irq_set[IRQ_SCRUB]        = scrub_event_i;
    irq_set[IRQ_FAULT]        = fault_event_i.valid;
  end

  always_comb begin
    global_old = '0;
    case (write_decode.global_offset)
      REG_IRQ_ENABLE:   global_old = WORD_W'(irq_enable_q);
      REG_MAX_WEIGHT:   global_old = WORD_W'(max_weight_q);
      REG_SCRUB_PERIOD: global_old = WORD_W'(scrub_period_q);
      REG_MAP_VRF:      global_old = WORD_W'(map_vrf_q);
      REG_FAULT_VRF:    global_old = WORD_W'(fault_vrf_q);
      REG_ACCT_SELECT:  global_old = WORD_W'({acct_class_q, 3'b000, acct_partition_q});
      default:          global_old = '0;
    endcase
  end

  assign global_new = merge_bytes(global_old, w_data_q, w_strb_q);
  assign irq_clear = (global_write && write_decode.global_offset == REG_IRQ_STATUS && w_strb_q[0])
      ? w_data_q[IRQ_W-1:0] : '0;

  // A status event in the same cycle as its clear leaves the bit set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q     <= '0;
      irq_enable_q     <= '0;
      max_weight_q     <= WEIGHT_W'(1);
      scrub_period_q   <= 8'd16;
      map_vrf_q        <= '0;
      map_refused_q    <= 1'b0;
      acct_partition_q <= '0;
      acct_class_q     <= '0;
      acct_refused_q   <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;

      if (global_write) begin
        case (write_decode.global_offset)
          REG_IRQ_ENABLE:   irq_enable_q <= global_new[IRQ_W-1:0];
          REG_MAX_WEIGHT:   max_weight_q <= global_new[WEIGHT_W-1:0];
          REG_SCRUB_PERIOD: scrub_period_q <= global_new[7:0];
          REG_MAP_VRF:      map_vrf_q <= global_new[VRF_W-1:0];
          REG_ACCT_SELECT: begin
            acct_partition_q <= global_new[PART_W-1:0];
            acct_class_q     <= global_new[ACCT_CLASS_LSB+:CLASS_W];
          end
          default:          ;
        endcase
      end

      if (map_answer) begin
        map_refused_q <= !map_wr_i.ok;
      end

      if (acct_answer) begin
        acct_refused_q <= acct_write_refused_i;
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // ECC REGISTERS
  // A write to a count clears it, whatever the data. Log and fault flag clear
  // on a one in bit 0.
  hem_vrf_use_t fault_last_q;
  logic         ecc_write;

  assign ecc_write = global_write && w_strb_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_vrf_q               <= '0;
      fault_last_q              <= '0;
      ecc_log_clear_o           <= 1'b0;
      ecc_corrected_clear_o     <= 1'b0;
      ecc_uncorrectable_clear_o <= 1'b0;
      fault_clear_o             <= '0;
    end else begin
      if (global_write && write_decode.global_offset == REG_FAULT_VRF) begin
        fault_vrf_q <= global_new[VRF_W-1:0];
      end
      if (fault_event_i.valid) begin
        fault_last_q <= fault_event_i;
      end
      ecc_log_clear_o <= ecc_write && write_decode.global_offset == REG_ECC_LOG_STATUS
          && w_data_q[0];
      ecc_corrected_clear_o <= ecc_write && write_decode.global_offset == REG_ECC_CORRECTED;
      ecc_uncorrectable_clear_o <= ecc_write && write_decode.global_offset == REG_ECC_UNCORRECTABLE;
      fault_clear_o <= '{
          valid: ecc_write && write_decode.global_offset == REG_FAULT_STATUS && w_data_q[0],
          vrf: fault_vrf_q
      };
    end
  end

  assign fault_select_o = fault_vrf_q;
  assign max_weight_o = (max_weight_q == '0) ? WEIGHT_W'(1) : max_weight_q;
  assign scrub_period_o = scrub_period_q;
  assign acct_answer = acct_wr_valid_q && acct_write_done_i;
  assign acct_partition_o = acct_partition_q;
  assign acct_class_o = acct_class_q;

  // PARTITION REGISTERS
  logic [     P-1:0][HOST_ADDR_W-1:0] cmd_base_q;
  logic [     P-1:0][RING_LOG2_W-1:0] cmd_size_q;
  logic [     P-1:0][ RING_IDX_W-1:0] cmd_prod_q;
  logic [     P-1:0][HOST_ADDR_W-1:0] cpl_base_q;
  logic [     P-1:0][RING_LOG2_W-1:0] cpl_size_q;
  logic [     P-1:0][ RING_IDX_W-1:0] cpl_cons_q;
  logic [     P-1:0][   WEIGHT_W-1:0] weight_q;
  logic [     P-1:0]                  enable_q;
  logic [     P-1:0]                  restart_q;
  logic [WORD_W-1:0]                  part_old;
  logic [WORD_W-1:0]                  part_new;
  logic                               part_write;

  assign part_write = write_go && !map_write && write_decode.part_hit;

  always_comb begin
    part_old = '0;
    case (write_decode.part_offset)
      REG_CMD_BASE_LO: part_old = cmd_base_q[write_decode.part][31:0];
      REG_CMD_BASE_HI: part_old = cmd_base_q[write_decode.part][63:32];
      REG_CMD_SIZE:    part_old = WORD_W'(cmd_size_q[write_decode.part]);
      REG_CMD_PROD:    part_old = WORD_W'(cmd_prod_q[write_decode.part]);
      REG_CPL_BASE_LO: part_old = cpl_base_q[write_decode.part][31:0];
      REG_CPL_BASE_HI: part_old = cpl_base_q[write_decode.part][63:32];
      REG_CPL_SIZE:    part_old = WORD_W'(cpl_size_q[write_decode.part]);
      REG_CPL_CONS:    part_old = WORD_W'(cpl_cons_q[write_decode.part]);
      REG_WEIGHT:      part_old = WORD_W'(weight_q[write_decode.part]);
      REG_CTRL:        part_old = WORD_W'(enable_q[write_decode.part]);
      default:         part_old = '0;
    endcase
  end

  assign part_new = merge_bytes(part_old, w_data_q, w_strb_q);

  for (genvar p = 0; p < P; p++) begin : g_part
    logic selected;
    logic locked;

    assign selected = part_write && write_decode.part == PART_IDX_W'(p);
    assign locked   = enable_q[p];

    // Ring geometry is frozen while the ring is enabled.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cmd_base_q[p] <= '0;
        cmd_size_q[p] <= RING_LOG2_W'(1);
        cmd_prod_q[p] <= '0;
        cpl_base_q[p] <= '0;
        cpl_size_q[p] <= RING_LOG2_W'(1);
        cpl_cons_q[p] <= '0;
        weight_q[p]   <= WEIGHT_W'(1);
        enable_q[p]   <= 1'b0;
        restart_q[p]  <= 1'b0;
      end else begin
        restart_q[p] <= selected && write_decode.part_offset == REG_CTRL && w_strb_q[0]
            && w_data_q[1];
        if (selected) begin
          case (write_decode.part_offset)
            REG_CMD_BASE_LO: begin
              if (!locked) cmd_base_q[p][31:0] <= {part_new[31:CMD_ALIGN_W], CMD_ALIGN_W'(0)};
            end
            REG_CMD_BASE_HI: begin
              if (!locked) cmd_base_q[p][63:32] <= part_new;
            end
            REG_CMD_SIZE: begin
              if (!locked) cmd_size_q[p] <= part_new[RING_LOG2_W-1:0];
            end
            REG_CMD_PROD: cmd_prod_q[p] <= part_new[RING_IDX_W-1:0] & ring_mask(cmd_size_q[p]);
            REG_CPL_BASE_LO: begin
              if (!locked) cpl_base_q[p][31:0] <= {part_new[31:CPL_ALIGN_W], CPL_ALIGN_W'(0)};
            end
            REG_CPL_BASE_HI: begin
              if (!locked) cpl_base_q[p][63:32] <= part_new;
            end
            REG_CPL_SIZE: begin
              if (!locked) cpl_size_q[p] <= part_new[RING_LOG2_W-1:0];
            end
            REG_CPL_CONS: cpl_cons_q[p] <= part_new[RING_IDX_W-1:0] & ring_mask(cpl_size_q[p]);
            REG_WEIGHT:   weight_q[p] <= part_new[WEIGHT_W-1:0];
            REG_CTRL:     enable_q[p] <= part_new[0];
            default:      ;
          endcase
        end
      end
    end

    assign ring_cfg_o[p].enable        = enable_q[p];
    assign ring_cfg_o[p].cmd_base      = cmd_base_q[p];
    assign ring_cfg_o[p].cmd_size_log2 = cmd_size_q[p];
    assign ring_cfg_o[p].cmd_prod      = cmd_prod_q[p];
    assign ring_cfg_o[p].cpl_base      = cpl_base_q[p];
    assign ring_cfg_o[p].cpl_size_log2 = cpl_size_q[p];
    assign ring_cfg_o[p].cpl_cons      = cpl_cons_q[p];
    assign ring_restart_o[p]           = restart_q[p];
    assign weight_o[p]                 = (weight_q[p] == '0) ? WEIGHT_W'(1) : weight_q[p];
  end

  // READ CHANNEL
  logic                      rvalid_q;
  logic         [WORD_W-1:0] rdata_q;
  hem_map_req_t              map_rd_q;
  logic                      read_take;
  logic                      map_read;
  decode_t                   read_decode;
  logic         [WORD_W-1:0] read_value;
  logic         [     P-1:0] stopped;
  logic         [WORD_W-1:0] scrub_read_value;
  logic         [WORD_W-1:0] ctr_read_value;
  logic         [WORD_W-1:0] walk_read_value;

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      stopped[p] = ring_status_i[p].stopped;
    end
  end

  assign s_axil_arready = open_q && !rvalid_q && !map_rd_q.valid;
  assign s_axil_rvalid  = rvalid_q;
  assign s_axil_rdata   = rdata_q;
  assign s_axil_rresp   = RESP_OKAY;

  assign read_take   = s_axil_arvalid && s_axil_arready;
  assign read_decode = decode(s_axil_araddr[ADDR_W-1:2]);
  assign map_read    = read_decode.global_hit && read_decode.global_offset == REG_MAP_PARTITION;

  always_comb begin
    hem_ring_cfg_t ring;
    read_value = '0;
    ring       = ring_cfg_o[read_decode.part];
    if (read_decode.global_hit) begin
      case (read_decode.global_offset)
        REG_ID:                read_value = BLOCK_ID;
        REG_VRFS:              read_value = WORD_W'(CFG.vrfs);
        REG_PARTITIONS:        read_value = WORD_W'(CFG.partitions);
        REG_STATUS:            read_value = WORD_W'(init_done_i);
        REG_IRQ_STATUS:        read_value = WORD_W'(irq_status_q);
        REG_IRQ_ENABLE:        read_value = WORD_W'(irq_enable_q);
        REG_MAX_WEIGHT:        read_value = WORD_W'(max_weight_q);
        REG_SCRUB_PERIOD:      read_value = WORD_W'(scrub_period_q);
        REG_MAP_VRF:           read_value = WORD_W'(map_vrf_q);
        REG_MAP_STATUS:        read_value = WORD_W'({map_refused_q, 1'b0});
        REG_RING_STOPPED:      read_value = WORD_W'(stopped);
        REG_ECC_LOG_STATUS: begin
          read_value = WORD_W'({
            ecc_log_i.source, 3'b000, ecc_log_i.replica, 2'b00, ecc_log_i.overflow, ecc_log_i.valid
          });
        end
        REG_ECC_LOG_WORD:      read_value = WORD_W'(ecc_log_i.word);
        REG_ECC_LOG_SYNDROME: begin
          read_value = WORD_W'({ecc_log_i.granule, 7'b0, ecc_log_i.syndrome});
        end
        REG_ECC_CORRECTED:     read_value = WORD_W'(ecc_corrected_i);
        REG_ECC_UNCORRECTABLE: read_value = WORD_W'(ecc_uncorrectable_i);
        REG_FAULT_VRF:         read_value = WORD_W'(fault_vrf_q);
        REG_FAULT_STATUS:      read_value = WORD_W'({fault_count_i, 15'b0, fault_selected_i});
        REG_FAULT_LAST:        read_value = {fault_last_q.valid, 19'b0, fault_last_q.vrf};
        REG_ACCT_SELECT:       read_value = WORD_W'({acct_class_q, 3'b000, acct_partition_q});
        REG_ACCT_RESERVATION:  read_value = WORD_W'(acct_reservation_i);
        REG_ACCT_CAP:          read_value = WORD_W'(acct_cap_i);
        REG_ACCT_USED:         read_value = WORD_W'(acct_used_i);
        REG_CLASS_FREE:        read_value = WORD_W'(class_free_i);
        REG_CLASS_DEFERRED:    read_value = WORD_W'(class_deferred_i);
        REG_ACCT_STATUS:       read_value = WORD_W'(acct_refused_q);
        default:               read_value = scrub_read_value | ctr_read_value | walk_read_value;
      endcase
    end else if (read_decode.part_hit) begin
      case (read_decode.part_offset)
        REG_CMD_BASE_LO: read_value = ring.cmd_base[31:0];
        REG_CMD_BASE_HI: read_value = ring.cmd_base[63:32];
        REG_CMD_SIZE:    read_value = WORD_W'(ring.cmd_size_log2);
        REG_CMD_PROD:    read_value = WORD_W'(ring.cmd_prod);
        REG_CMD_CONS:    read_value = WORD_W'(ring_status_i[read_decode.part].cmd_cons);
        REG_CPL_BASE_LO: read_value = ring.cpl_base[31:0];
        REG_CPL_BASE_HI: read_value = ring.cpl_base[63:32];
        REG_CPL_SIZE:    read_value = WORD_W'(ring.cpl_size_log2);
        REG_CPL_PROD:    read_value = WORD_W'(ring_status_i[read_decode.part].cpl_prod);
        REG_CPL_CONS:    read_value = WORD_W'(ring.cpl_cons);
        REG_WEIGHT:      read_value = WORD_W'(weight_q[read_decode.part]);
        REG_CTRL:        read_value = WORD_W'(ring.enable);
        REG_PART_STATUS: begin
          read_value = WORD_W'({
            ring_status_i[read_decode.part].cpl_phase,
            ring_status_i[read_decode.part].error_resp,
            ring_status_i[read_decode.part].stopped
          });
        end
        default:         read_value = '0;
      endcase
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
        map_rd_q.vrf       <= map_vrf_q;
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

  // SCRUBBER REGISTERS
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_CTRL = 8'h80;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_CORRECTED = 8'h84;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_UNCORRECTABLE = 8'h88;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_LOST = 8'h8C;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_DROPPED = 8'h90;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_PASSES = 8'h94;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_PASS_FRAMES = 8'h98;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_LOG = 8'h9C;

  logic scrub_enable_q;
  logic scrub_clear_q;
  logic scrub_ctrl_write;

  assign scrub_ctrl_write = global_write && write_decode.global_offset == REG_SCRUB_CTRL
      && w_strb_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_enable_q <= 1'b0;
      scrub_clear_q  <= 1'b0;
    end else begin
      scrub_clear_q <= scrub_ctrl_write && w_data_q[1];
      if (scrub_ctrl_write) begin
        scrub_enable_q <= w_data_q[0];
      end
    end
  end

  assign scrub_enable_o = scrub_enable_q;
  assign scrub_clear_o  = scrub_clear_q;

  always_comb begin
    case (read_decode.global_offset)
      REG_SCRUB_CTRL:          scrub_read_value = WORD_W'(scrub_enable_q);
      REG_SCRUB_CORRECTED:     scrub_read_value = scrub_corrected_i;
      REG_SCRUB_UNCORRECTABLE: scrub_read_value = scrub_uncorrectable_i;
      REG_SCRUB_LOST:          scrub_read_value = scrub_lost_i;
      REG_SCRUB_DROPPED:       scrub_read_value = scrub_dropped_i;
      REG_SCRUB_PASSES:        scrub_read_value = scrub_passes_i;
      REG_SCRUB_PASS_FRAMES:   scrub_read_value = scrub_pass_frames_i;
      REG_SCRUB_LOG:           scrub_read_value = scrub_log_i;
      default:                 scrub_read_value = '0;
    endcase
  end

  // VRF COUNTER REGISTERS
  // A write of CTR_CTRL with SNAPSHOT or CLEAR asks both lanes for the counts
  // of CTR_VRF, and its write response waits for the answer.
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_VRF = 8'hA0;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_CTRL = 8'hA4;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_HIT_LO = 8'hA8;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_HIT_HI = 8'hAC;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_MISS_LO = 8'hB0;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_MISS_HI = 8'hB4;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_ERROR_LO = 8'hB8;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_ERROR_HI = 8'hBC;
  localparam int unsigned CTR_PAD_W = 2 * WORD_W;

  logic [ VRF_W-1:0] ctr_vrf_q;
  logic              ctr_clear_q;
  logic [ CTR_W-1:0] ctr_hit_q;
  logic [ CTR_W-1:0] ctr_miss_q;
  logic [ CTR_W-1:0] ctr_error_q;
  logic [WORD_W-1:0] ctr_vrf_new;
  logic              ctr_vrf_write;

  assign ctr_write = write_decode.global_hit && write_decode.global_offset == REG_CTR_CTRL
      && w_strb_q[0] && (w_data_q[0] || w_data_q[1]);
  assign ctr_answer = ctr_valid_q && ctr_done_i[0] && ctr_done_i[1];
  assign ctr_vrf_write = global_write && write_decode.global_offset == REG_CTR_VRF;
  assign ctr_vrf_new = merge_bytes(WORD_W'(ctr_vrf_q), w_data_q, w_strb_q);

  // Counts of the two lanes wrap together, so their sum wraps the same way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctr_vrf_q   <= '0;
      ctr_valid_q <= 1'b0;
      ctr_clear_q <= 1'b0;
      ctr_hit_q   <= '0;
      ctr_miss_q  <= '0;
      ctr_error_q <= '0;
    end else begin
      if (ctr_vrf_write) begin
        ctr_vrf_q <= ctr_vrf_new[VRF_W-1:0];
      end

      if (write_go && ctr_write) begin
        ctr_valid_q <= 1'b1;
        ctr_clear_q <= w_data_q[1];
      end else if (ctr_answer) begin
        ctr_valid_q <= 1'b0;
      end

      if (ctr_answer) begin
        ctr_hit_q   <= ctr_hit_i[0] + ctr_hit_i[1];
        ctr_miss_q  <= ctr_miss_i[0] + ctr_miss_i[1];
        ctr_error_q <= ctr_error_i[0] + ctr_error_i[1];
      end
    end
  end

  assign ctr_valid_o = ctr_valid_q;
  assign ctr_vrf_o   = ctr_vrf_q;
  assign ctr_clear_o = ctr_clear_q;

  always_comb begin
    logic [CTR_PAD_W-1:0] hit;
    logic [CTR_PAD_W-1:0] miss;
    logic [CTR_PAD_W-1:0] error;
    hit   = CTR_PAD_W'(ctr_hit_q);
    miss  = CTR_PAD_W'(ctr_miss_q);
    error = CTR_PAD_W'(ctr_error_q);
    case (read_decode.global_offset)
      REG_CTR_VRF:      ctr_read_value = WORD_W'(ctr_vrf_q);
      REG_CTR_HIT_LO:   ctr_read_value = hit[WORD_W-1:0];
      REG_CTR_HIT_HI:   ctr_read_value = hit[CTR_PAD_W-1:WORD_W];
      REG_CTR_MISS_LO:  ctr_read_value = miss[WORD_W-1:0];
      REG_CTR_MISS_HI:  ctr_read_value = miss[CTR_PAD_W-1:WORD_W];
      REG_CTR_ERROR_LO: ctr_read_value = error[WORD_W-1:0];
      REG_CTR_ERROR_HI: ctr_read_value = error[CTR_PAD_W-1:WORD_W];
      default:          ctr_read_value = '0;
    endcase
  end

  // WALK CHUNK REGISTER
  // A chunk of zero frames would never end, so a stored zero acts as one.
  localparam logic [GLOBAL_OFF_W-1:0] REG_WALK_CHUNK = 8'hC0;
  localparam logic [FRAMES_W-1:0] WALK_CHUNK_RESET = FRAMES_W'(16);

  logic [FRAMES_W-1:0] walk_chunk_q;
  logic [  WORD_W-1:0] walk_chunk_new;

  assign walk_chunk_new = merge_bytes(WORD_W'(walk_chunk_q), w_data_q, w_strb_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_chunk_q <= WALK_CHUNK_RESET;
    end else if (global_write && write_decode.global_offset == REG_WALK_CHUNK) begin
      walk_chunk_q <= walk_chunk_new[FRAMES_W-1:0];
    end
  end

  assign walk_chunk_o = (walk_chunk_q == '0) ? FRAMES_W'(1) : walk_chunk_q;
  assign walk_read_value = (read_decode.global_offset == REG_WALK_CHUNK) ? WORD_W'(walk_chunk_q) : '0;

  // Protection bits are accepted and ignored.
  logic unused_ok;
  assign unused_ok = ^{
    s_axil_awprot,
    s_axil_arprot,
    aw_addr_q[1:0],
    s_axil_araddr[1:0],
    global_new[WORD_W-1:VRF_W],
    ctr_vrf_new[WORD_W-1:VRF_W],
    walk_chunk_new[WORD_W-1:FRAMES_W],
    map_rd_i.ok,
    map_rd_i.faulted,
    map_wr_i.partition,
    map_wr_i.faulted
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

  assert property (@(posedge clk) disable iff (!rst_n)
      acct_write_valid_o && !acct_write_done_i |=> acct_write_valid_o && $stable(
      {acct_write_cap_o, acct_write_value_o, acct_partition_o, acct_class_o}
  ))
  else $error("hem_host_regs: account write request not held");

  assert property (@(posedge clk) disable iff (!rst_n) acct_write_done_i |-> acct_write_valid_o)
  else $error("hem_host_regs: account write answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) acct_write_valid_o |-> !s_axil_bvalid)
  else $error("hem_host_regs: write response before the account answer");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rvalid_q, map_rd_q.valid}))
  else $error("hem_host_regs: read channel holds two accesses");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
