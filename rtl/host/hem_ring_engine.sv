// Command and completion rings over the AXI4 manager port.
module hem_ring_engine
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned ID_W = 4,
    localparam int unsigned P = CFG.partitions,
    localparam int unsigned FILL_W = $clog2(CFG.queue_depth + 1)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    output logic                                        m_axi_awvalid,
    input  logic                                        m_axi_awready,
    output logic             [ID_W-1:0]                 m_axi_awid,
    output logic             [    63:0]                 m_axi_awaddr,
    output logic             [     7:0]                 m_axi_awlen,
    output logic             [     2:0]                 m_axi_awsize,
    output logic             [     1:0]                 m_axi_awburst,
    output logic             [     3:0]                 m_axi_awcache,
    output logic             [     2:0]                 m_axi_awprot,
    output logic                                        m_axi_wvalid,
    input  logic                                        m_axi_wready,
    output logic             [   127:0]                 m_axi_wdata,
    output logic             [    15:0]                 m_axi_wstrb,
    output logic                                        m_axi_wlast,
    input  logic                                        m_axi_bvalid,
    output logic                                        m_axi_bready,
    input  logic             [ID_W-1:0]                 m_axi_bid,
    input  logic             [     1:0]                 m_axi_bresp,
    output logic                                        m_axi_arvalid,
    input  logic                                        m_axi_arready,
    output logic             [ID_W-1:0]                 m_axi_arid,
    output logic             [    63:0]                 m_axi_araddr,
    output logic             [     7:0]                 m_axi_arlen,
    output logic             [     2:0]                 m_axi_arsize,
    output logic             [     1:0]                 m_axi_arburst,
    output logic             [     3:0]                 m_axi_arcache,
    output logic             [     2:0]                 m_axi_arprot,
    input  logic                                        m_axi_rvalid,
    output logic                                        m_axi_rready,
    input  logic             [ID_W-1:0]                 m_axi_rid,
    input  logic             [   127:0]                 m_axi_rdata,
    input  logic             [     1:0]                 m_axi_rresp,
    input  logic                                        m_axi_rlast,
    input  logic                                        init_done_i,
    input  hem_ring_cfg_t    [   P-1:0]                 ring_cfg_i,
    input  logic             [   P-1:0]                 ring_restart_i,
    output hem_ring_status_t [   P-1:0]                 ring_status_o,
    output logic             [   P-1:0]                 queue_push_o,
    output hem_cmd_t                                    queue_cmd_o,
    input  logic             [   P-1:0][    FILL_W-1:0] queue_count_i,
    input  logic                                        cpl_valid_i,
    output logic                                        cpl_ready_o,
    input  hem_cpl_req_t                                cpl_i,
    output logic             [   P-1:0][RING_IDX_W-1:0] cpl_free_o
);

  // ENABLE EDGE
  logic [P-1:0] enable_seen_q;
  logic [P-1:0] enable_rise;

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      enable_rise[p] = ring_cfg_i[p].enable && !enable_seen_q[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_seen_q <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        enable_seen_q[p] <= ring_cfg_i[p].enable;
      end
    end
  end

  // COMMAND FETCH
  logic [P-1:0][RING_IDX_W-1:0] cmd_cons;
  logic [P-1:0]                 read_error;
  logic [  1:0]                 read_error_resp;
  logic [P-1:0]                 stopped_q;

  hem_ring_fetch #(
      .CFG (CFG),
      .ID_W(ID_W)
  ) u_fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .init_done_i      (init_done_i),
      .ring_cfg_i       (ring_cfg_i),
      .enable_rise_i    (enable_rise),
      .stopped_i        (stopped_q),
      .cmd_cons_o       (cmd_cons),
      .read_error_o     (read_error),
      .read_error_resp_o(read_error_resp),
      .queue_push_o     (queue_push_o),
      .queue_cmd_o      (queue_cmd_o),
      .queue_count_i    (queue_count_i)
  );

  // COMPLETION WRITES
  logic [P-1:0][RING_IDX_W-1:0] cpl_prod;
  logic [P-1:0]                 cpl_phase;
  logic [P-1:0]                 cpl_event;
  logic [P-1:0]                 write_error;
  logic [  1:0]                 write_error_resp;
  logic [P-1:0]                 hold_q;

  hem_cpl_writer #(
      .CFG (CFG),
      .ID_W(ID_W)
  ) u_cpl_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .ring_cfg_i        (ring_cfg_i),
      .enable_rise_i     (enable_rise),
      .hold_i            (hold_q),
      .cpl_valid_i       (cpl_valid_i),
      .cpl_ready_o       (cpl_ready_o),
      .cpl_i             (cpl_i),
      .cpl_free_o        (cpl_free_o),
      .cpl_prod_o        (cpl_prod),
      .cpl_phase_o       (cpl_phase),
      .cpl_event_o       (cpl_event),
      .write_error_o     (write_error),
      .write_error_resp_o(write_error_resp)
  );

  // STOP AND RESTART
  // Any AXI error stops fetching for its partition. A write error also holds
  // the partition's completions until RESTART. A restart in the same cycle
  // as a new error loses to the error.
  logic [P-1:0][1:0] error_resp_q;
  logic [P-1:0]      error_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q     <= '0;
      hold_q        <= '0;
      error_resp_q  <= '0;
      error_event_q <= '0;
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        error_event_q[p] <= read_error[p] || write_error[p];
        if (write_error[p]) begin
          stopped_q[p]    <= 1'b1;
          hold_q[p]       <= 1'b1;
          error_resp_q[p] <= write_error_resp;
        end else if (read_error[p]) begin
          stopped_q[p]    <= 1'b1;
          error_resp_q[p] <= read_error_resp;
        end else if (ring_restart_i[p] && stopped_q[p]) begin
          stopped_q[p]    <= 1'b0;
          hold_q[p]       <= 1'b0;
          error_resp_q[p] <= '0;
        end
      end
    end
  end

  // STATUS
  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      ring_status_o[p].cmd_cons    = cmd_cons[p];
      ring_status_o[p].cpl_prod    = cpl_prod[p];
      ring_status_o[p].cpl_phase   = cpl_phase[p];
      ring_status_o[p].stopped     = stopped_q[p];
      ring_status_o[p].error_resp  = error_resp_q[p];
      ring_status_o[p].cpl_event   = cpl_event[p];
      ring_status_o[p].error_event = error_event_q[p];
    end
  end

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
       m_axi_arprot}
  ))
  else $error("hem_ring_engine: AR not held until arready");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
       m_axi_awprot}
  ))
  else $error("hem_ring_engine: AW not held until awready");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("hem_ring_engine: W not held until wready");

  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done_i |-> !m_axi_arvalid && queue_push_o == '0)
  else $error("hem_ring_engine: command fetched before init done");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready}
  ))
  else $error("hem_ring_engine: unknown AXI control");

  assert property (@(posedge clk) disable iff (!rst_n) (hold_q & ~stopped_q) == '0)
  else $error("hem_ring_engine: completions held on a running partition");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
