  // The testbench that includes this file may define HEM_TB_CFG as the
  // configuration of its design.
`ifdef HEM_TB_CFG
  localparam hem_cfg_t CFG = `HEM_TB_CFG;
`else
  localparam hem_cfg_t CFG = HEM_CFG_REDUCED;
`endif

  // Init takes one cycle per word of the deepest node memory.
  function automatic int unsigned deepest_memory(hem_cfg_t cfg);
    int unsigned words = 0;
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      if (cfg.depth4[stage] > words) words = cfg.depth4[stage];
      if (cfg.depth6[stage] > words) words = cfg.depth6[stage];
    end
    return words;
  endfunction

  localparam int unsigned PARTS = CFG.partitions;
  localparam int unsigned VRFS = CFG.vrfs;
  localparam int unsigned LANES = 2;
  localparam int unsigned LATENCY = lookup_latency(CFG);
  localparam int unsigned FRAME = 10;
  localparam int unsigned INIT_CYCLES = deepest_memory(CFG);
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned WATCHDOG_CYCLES = 40000;

  // REGISTER MAP
  localparam int unsigned REG_ID = 'h000;
  localparam int unsigned REG_VRFS = 'h004;
  localparam int unsigned REG_PARTITIONS = 'h008;
  localparam int unsigned REG_STATUS = 'h00C;
  localparam int unsigned REG_IRQ_STATUS = 'h010;
  localparam int unsigned REG_IRQ_ENABLE = 'h014;
  localparam int unsigned REG_MAX_WEIGHT = 'h018;
  localparam int unsigned REG_SCRUB_PERIOD = 'h01C;
  localparam int unsigned REG_MAP_VRF = 'h020;
  localparam int unsigned REG_MAP_PARTITION = 'h024;
  localparam int unsigned REG_MAP_STATUS = 'h028;
  localparam int unsigned REG_RING_STOPPED = 'h02C;
  localparam int unsigned REG_ACCT_SELECT = 'h040;
  localparam int unsigned REG_CLASS_FREE = 'h050;
  localparam int unsigned REG_CLASS_DEFERRED = 'h054;
  localparam int unsigned PART_BASE = 'h100;
  localparam int unsigned PART_STRIDE = 'h40;
  localparam int unsigned P_CMD_BASE_LO = 'h00;
  localparam int unsigned P_CMD_BASE_HI = 'h04;
  localparam int unsigned P_CMD_SIZE = 'h08;
  localparam int unsigned P_CMD_PROD = 'h0C;
  localparam int unsigned P_CMD_CONS = 'h10;
  localparam int unsigned P_CPL_BASE_LO = 'h14;
  localparam int unsigned P_CPL_BASE_HI = 'h18;
  localparam int unsigned P_CPL_SIZE = 'h1C;
  localparam int unsigned P_CPL_PROD = 'h20;
  localparam int unsigned P_CPL_CONS = 'h24;
  localparam int unsigned P_WEIGHT = 'h28;
  localparam int unsigned P_CTRL = 'h2C;
  localparam int unsigned P_STATUS = 'h30;

  localparam logic [31:0] ID_VALUE = 32'h48454D01;
  localparam logic [31:0] IRQ_RING_ERROR = 32'h2;
  localparam logic [31:0] IRQ_MAP_REFUSED = 32'h4;
  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_RESTART = 32'h2;

  // Host memory layout, with upper address bits set to exercise the high
  // base registers.
  localparam logic [63:0] CMD_REGION = 64'h0000_00A5_0000_0000;
  localparam logic [63:0] CPL_REGION = 64'h0000_00C3_0000_0000;
  localparam logic [63:0] RING_STRIDE = 64'h0000_0000_0010_0000;

  // CLOCK, RESET AND CYCLE COUNT
  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  longint unsigned cyc = 0;
  int unsigned     edges_since_rise = 0;

  always #(HALF_PERIOD) clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // Reset falls before the first edge so that every flop sees its edge.
  initial begin
    #1 rst_n = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges_since_rise <= 0;
    else if (edges_since_rise < 1000) edges_since_rise <= edges_since_rise + 1;
  end

  // DUT
  // The testbench that includes this file defines HEM_TB_DUT as the module to
  // place here, with its parameters.
  logic     [   LANES-1:0] req_valid;
  logic     [   LANES-1:0] req_ready;
  hem_req_t [   LANES-1:0] req;
  logic     [   LANES-1:0] rsp_valid;
  hem_rsp_t [   LANES-1:0] rsp;

  logic                    s_axil_awvalid;
  logic                    s_axil_awready;
  logic     [        15:0] s_axil_awaddr;
  logic     [         2:0] s_axil_awprot;
  logic                    s_axil_wvalid;
  logic                    s_axil_wready;
  logic     [        31:0] s_axil_wdata;
  logic     [         3:0] s_axil_wstrb;
  logic                    s_axil_bvalid;
  logic                    s_axil_bready;
  logic     [         1:0] s_axil_bresp;
  logic                    s_axil_arvalid;
  logic                    s_axil_arready;
  logic     [        15:0] s_axil_araddr;
  logic     [         2:0] s_axil_arprot;
  logic                    s_axil_rvalid;
  logic                    s_axil_rready;
  logic     [        31:0] s_axil_rdata;
  logic     [         1:0] s_axil_rresp;

  logic                    m_axi_awvalid;
  logic                    m_axi_awready;
  logic     [AXI_ID_W-1:0] m_axi_awid;
  logic     [        63:0] m_axi_awaddr;
  logic     [         7:0] m_axi_awlen;
  logic     [         2:0] m_axi_awsize;
  logic     [         1:0] m_axi_awburst;
  logic     [         3:0] m_axi_awcache;
  logic     [         2:0] m_axi_awprot;
  logic                    m_axi_wvalid;
  logic                    m_axi_wready;
  logic     [       127:0] m_axi_wdata;
  logic     [        15:0] m_axi_wstrb;
  logic                    m_axi_wlast;
  logic                    m_axi_bvalid;
  logic                    m_axi_bready;
  logic     [AXI_ID_W-1:0] m_axi_bid;
  logic     [         1:0] m_axi_bresp;
  logic                    m_axi_arvalid;
  logic                    m_axi_arready;
  logic     [AXI_ID_W-1:0] m_axi_arid;
  logic     [        63:0] m_axi_araddr;
  logic     [         7:0] m_axi_arlen;
  logic     [         2:0] m_axi_arsize;
  logic     [         1:0] m_axi_arburst;
  logic     [         3:0] m_axi_arcache;
  logic     [         2:0] m_axi_arprot;
  logic                    m_axi_rvalid;
  logic                    m_axi_rready;
  logic     [AXI_ID_W-1:0] m_axi_rid;
  logic     [       127:0] m_axi_rdata;
  logic     [         1:0] m_axi_rresp;
  logic                    m_axi_rlast;
  logic                    irq;

  `HEM_TB_DUT dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_i         (req),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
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
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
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
      .irq_o         (irq)
  );
  `undef HEM_TB_DUT

  // HOST MEMORY AND REGISTER DRIVER
  hem_tb_axi_mem #(
      .ID_W(AXI_ID_W)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cyc),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  hem_tb_axil #(
      .ADDR_W(16)
  ) u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cyc),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  // VERDICT
  // The last line of every run is "N passed, N failed".
  hem_ref_model    model = new(CFG);
  hem_tb_gen       gen = new(model, CFG.vrfs);
  string           test_name;
  int unsigned     errors = 0;
  int unsigned     max_errors = 10;
  longint unsigned checks = 0;

  function automatic void verdict_line();
    $display("%0d passed, %0d failed", checks, errors);
  endfunction

  task automatic finish_fail(string reason);
    errors++;
    $display("TEST FAILED: %s", reason);
    verdict_line();
    $fatal(1, "%s: %s", test_name, reason);
  endtask

  function automatic void pass();
    checks++;
  endfunction

  function automatic void fail(string what);
    errors++;
    $display("ERROR @%0d: %s", cyc, what);
    if (errors >= max_errors) begin
      $display("TEST FAILED: %0d errors", errors);
      verdict_line();
      $fatal(1, "%s: stopped after %0d errors", test_name, errors);
    end
  endfunction

  function automatic void note(string what);
    $display("[%0d] %s", cyc, what);
  endfunction

  `include "hem_tb_lanes.svh"
  `include "hem_tb_host.svh"

  // WATCHDOG
  // Progress is a lookup response or a completion written; waits that
  // expect neither (init, a stalled ring) call kick().
  longint unsigned last_progress = 0;
  longint unsigned progress_marker = 0;
  longint unsigned max_cycles = 3_000_000;

  function automatic void kick();
    last_progress = cyc;
  endfunction

  always @(posedge clk) begin
    if (rsp_valid != '0 || completions_seen != progress_marker) begin
      last_progress   = cyc;
      progress_marker = completions_seen;
    end
    if (cyc - last_progress > WATCHDOG_CYCLES) begin
      finish_fail($sformatf("watchdog: nothing completed for %0d cycles", WATCHDOG_CYCLES));
    end
    if (cyc > max_cycles) finish_fail($sformatf("test ran past %0d cycles", max_cycles));
  end
