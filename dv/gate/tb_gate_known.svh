  // CONTROL OUTPUTS
  // Every valid, ready and interrupt output of the top, in the order of
  // control_names.
  localparam int unsigned CONTROLS = 15;

  string control_names[CONTROLS] = '{
      "req_ready_o[0]",
      "req_ready_o[1]",
      "rsp_valid_o[0]",
      "rsp_valid_o[1]",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "irq_o"
  };

  function automatic logic [CONTROLS-1:0] controls();
    return {
      irq,
      m_axi_rready,
      m_axi_arvalid,
      m_axi_bready,
      m_axi_wvalid,
      m_axi_awvalid,
      s_axil_rvalid,
      s_axil_arready,
      s_axil_bvalid,
      s_axil_wready,
      s_axil_awready,
      rsp_valid[1],
      rsp_valid[0],
      req_ready[1],
      req_ready[0]
    };
  endfunction

  // Fields that a valid output qualifies, by the name of that valid
  function automatic string qualified_unknown();
    if (m_axi_awvalid === 1'b1 &&
        $isunknown({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}))
      return "m_axi_aw fields";
    if (m_axi_wvalid === 1'b1 && $isunknown({m_axi_wstrb, m_axi_wlast})) return "m_axi_w fields";
    if (m_axi_arvalid === 1'b1 &&
        $isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}))
      return "m_axi_ar fields";
    if (s_axil_bvalid === 1'b1 && $isunknown(s_axil_bresp)) return "s_axil_bresp";
    if (s_axil_rvalid === 1'b1 && $isunknown(s_axil_rresp)) return "s_axil_rresp";
    for (int lane = 0; lane < LANES; lane++) begin
      if (rsp_valid[lane] === 1'b1 && $isunknown({rsp[lane].tag, rsp[lane].status}))
        return $sformatf("rsp_o[%0d] tag and status", lane);
    end
    return "";
  endfunction

  // One check per output, naming those that are X or Z
  function automatic void expect_controls_known(string when);
    logic [CONTROLS-1:0] value = controls();
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(value[i])) fail($sformatf("%s: %s is %b", when, control_names[i], value[i]));
      else pass();
    end
  endfunction

  // START FROM X
  // Before reset reaches the design no register has a value, so some control
  // output must still be unknown. A run where all are known did not start
  // from X and fails.
  initial begin
    logic [CONTROLS-1:0] value;
    automatic int unsigned unknown = 0;
    #2;
    value = controls();
    for (int i = 0; i < CONTROLS; i++) if ($isunknown(value[i])) unknown++;
    if (unknown != 0) begin
      note($sformatf("start from X: %0d of %0d control outputs unknown before reset", unknown,
                     CONTROLS));
      pass();
    end else begin
      fail("every control output is known before reset, so the run did not start from X");
    end
  end

  // KNOWN AFTER RESET
  // From the first edge after reset is released to the end of the test, every
  // control output and every field qualified by a valid must be 0 or 1. Each
  // output fails at most once, and passes once at the end if it never failed.
  bit [CONTROLS-1:0] control_failed = '0;
  bit                qualified_failed = 1'b0;
  bit                known_watch = 1'b0;

  always @(posedge clk) begin
    if (known_watch) begin
      automatic logic [CONTROLS-1:0] value = controls();
      automatic string field = qualified_unknown();
      for (int i = 0; i < CONTROLS; i++) begin
        if (!control_failed[i] && $isunknown(value[i])) begin
          control_failed[i] = 1'b1;
          fail($sformatf("%s is %b after reset", control_names[i], value[i]));
        end
      end
      if (!qualified_failed && field != "") begin
        qualified_failed = 1'b1;
        fail($sformatf("%s unknown while valid", field));
      end
    end
  end

  function automatic void known_watch_end();
    known_watch = 1'b0;
    for (int i = 0; i < CONTROLS; i++) if (!control_failed[i]) pass();
    if (!qualified_failed) pass();
  endfunction
