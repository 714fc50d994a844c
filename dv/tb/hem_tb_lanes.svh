  // LANE DRIVERS
  // Requests wait in one queue per lane. A driver offers the head with
  // random idle cycles and holds it until the lane accepts it.
  hem_req_t      lane_q      [LANES]           [$];
  int unsigned   lane_gap_pct[LANES] = '{0, 0};
  hem_ref_lookup expected    [LANES]           [$];

  initial begin
    req_valid <= '0;
    req <= '0;
  end

  // TRAFFIC GENERATOR
  // While traffic is on, both queues are kept topped up with lookups on the
  // generator's traffic VRFs.
  bit          traffic_on = 1'b0;
  int unsigned traffic_depth = 4;

  task automatic sweep(int unsigned vrfs[$], int unsigned random_keys = 8);
    hem_req_t first [$];
    hem_req_t second[$];
    gen.sweep_requests(vrfs, random_keys, first, second);
    foreach (first[i]) lane_q[0].push_back(first[i]);
    foreach (second[i]) lane_q[1].push_back(second[i]);
    wait_lookups();
  endtask

  task automatic wait_lookups(int unsigned timeout = 200000);
    longint unsigned start = cyc;
    while (lane_q[0].size() != 0 || lane_q[1].size() != 0 || expected[0].size() != 0 ||
           expected[1].size() != 0) begin
      @(posedge clk);
      if (cyc - start > timeout) begin
        finish_fail($sformatf("lookups not answered after %0d cycles", timeout));
      end
    end
  endtask

  // EDGE SAMPLES
  // Handshakes are sampled at the rising edge and checked at the falling
  // edge, after the host memory has logged its own handshakes of that edge.
  bit              sample_reset;
  bit              sample_accept                                                     [LANES];
  hem_req_t        sample_req                                                        [LANES];
  bit              sample_rsp                                                        [LANES];
  hem_rsp_t        sample_rsp_data                                                   [LANES];
  longint unsigned sample_cycle;

  // Ready pattern and init time
  bit              init_seen = 1'b0;
  longint unsigned release_cycle = 0;
  longint unsigned first_ready_cycle = 0;
  int unsigned     high_run = 0;
  bit              low_seen = 1'b0;
  bit              accepted_since_reset = 1'b0;
  bit              first_cycle_register = 1'b0;  // a register access was driven then
  longint unsigned first_accept_cycle = 0;

  // Measurements
  bit              measure_on = 1'b0;
  longint unsigned measure_cycles = 0;
  longint unsigned measure_accepts                                                   [LANES];
  int unsigned     latency_min = '1;
  int unsigned     latency_max = 0;
  longint unsigned lookups_checked = 0;

  function automatic void check_quiet(string when);
    if (req_ready != '0) fail($sformatf("req_ready_o %b %s", req_ready, when));
    if (rsp_valid != '0) fail($sformatf("rsp_valid_o %b %s", rsp_valid, when));
    if (s_axil_awready || s_axil_wready || s_axil_arready) begin
      fail($sformatf("AXI4-Lite ready high %s", when));
    end
    if (s_axil_bvalid || s_axil_rvalid) fail($sformatf("AXI4-Lite response valid %s", when));
    if (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid) begin
      fail($sformatf("AXI4 manager valid high %s", when));
    end
    if (irq) fail($sformatf("irq_o high %s", when));
  endfunction

  always @(posedge clk) begin
    sample_cycle = cyc;
    sample_reset = !rst_n || edges_since_rise <= 1;
    if (rst_n && edges_since_rise == 1) release_cycle = cyc;
    if (rst_n && edges_since_rise == 2) first_cycle_register = s_axil_arvalid || s_axil_awvalid;

    // A flop that starts low on its reset net sees no falling edge at time
    // 0, so in simulation reset takes hold only at the first clock edge.
    if (sample_reset) begin
      if (cyc != 0) check_quiet("in reset");
      init_seen = 1'b0;
      accepted_since_reset = 1'b0;
    end else begin
      if (req_ready[0] != req_ready[1]) fail($sformatf("lane readies differ: %b", req_ready));
      if (!init_seen) begin
        if (req_ready[0]) begin
          init_seen = 1'b1;
          first_ready_cycle = cyc;
          high_run = 1;
          low_seen = 1'b0;
        end
      end else if (req_ready[0]) begin
        high_run++;
        if (high_run > FRAME - 1) fail($sformatf("ready high for %0d cycles in a row", high_run));
      end else begin
        if (low_seen && high_run != FRAME - 1) begin
          fail($sformatf("ready low after %0d ready cycles, expected %0d", high_run, FRAME - 1));
        end
        low_seen = 1'b1;
        high_run = 0;
      end
    end

    for (int l = 0; l < LANES; l++) begin
      sample_accept[l] = req_valid[l] && req_ready[l] && !sample_reset;
      sample_req[l] = req[l];
      sample_rsp[l] = rsp_valid[l];
      sample_rsp_data[l] = rsp[l];
      if (sample_accept[l]) begin
        void'(lane_q[l].pop_front());
        if (!accepted_since_reset) first_accept_cycle = cyc;
        accepted_since_reset = 1'b1;
      end
      if (lane_q[l].size() != 0 && ((req_valid[l] && !sample_accept[l]) || $urandom_range(
              99
          ) >= lane_gap_pct[l])) begin
        req_valid[l] <= 1'b1;
        req[l] <= lane_q[l][0];
      end else begin
        req_valid[l] <= 1'b0;
      end
    end

    if (measure_on && init_seen) begin
      measure_cycles++;
      for (int l = 0; l < LANES; l++) if (sample_accept[l]) measure_accepts[l]++;
    end
  end

  // COMPLETIONS ON THE PORT
  // A command's window closes at the first edge that carries its
  // completion beat on the W channel, which can come several cycles before
  // the host memory stores the write (an address handshake held back, or a
  // burst of several completions). A lookup accepted at a later edge must
  // see the command's outcome: applied when the beat says success, not
  // applied for a status that writes nothing, and either table for partly
  // applied. The entry is tied to the fetch it belongs to, so a command
  // that software writes again is judged afresh.
  typedef struct {
    longint unsigned cycle;       // edge of the first beat seen
    longint unsigned data_cycle;  // read data of the command it belongs to
    int              status;
  } cpl_sighting_t;

  hem_ref_cmd      submitted[PARTS][$];  // rung or written, not yet completed
  cpl_sighting_t   cpl_seen[longint unsigned];  // by cookie
  longint unsigned port_decided = 0;  // lookups judged with a posted command decided

  function automatic hem_ref_cmd submitted_record(longint unsigned cookie);
    for (int p = 0; p < PARTS; p++) begin
      for (int i = 0; i < submitted[p].size(); i++) begin
        if (submitted[p][i].cmd.cookie == cookie) return submitted[p][i];
      end
    end
    return null;
  endfunction

  always @(posedge clk) begin
    if (rst_n && m_axi_wvalid) begin
      automatic hem_cpl_t cpl = hem_cpl_t'(m_axi_wdata);
      automatic hem_ref_cmd record = submitted_record(cpl.cookie);
      if (record != null && record.read_ok &&
          (!cpl_seen.exists(cpl.cookie) || cpl_seen[cpl.cookie].data_cycle != record.data_cycle)) begin
        cpl_seen[cpl.cookie] = '{cycle: cyc, data_cycle: record.data_cycle, status: int'(cpl.status)};
      end
    end
  end

  // Status of a pending command whose completion was on the port before
  // the given edge, or -1.
  function automatic int posted_status(hem_cmd_t cmd, longint unsigned edge_cycle);
    hem_ref_cmd record;
    if (!cpl_seen.exists(cmd.cookie) || cpl_seen[cmd.cookie].cycle >= edge_cycle) return -1;
    record = submitted_record(cmd.cookie);
    if (record == null || cpl_seen[cmd.cookie].data_cycle != record.data_cycle) return -1;
    return cpl_seen[cmd.cookie].status;
  endfunction

  // The model's answer set, with the posted commands taken as decided: a
  // success is applied in every answer, and a status that writes nothing is
  // left out. The others stay optional, in order, as the model takes them.
  function automatic void port_answer_set(int unsigned vrf, logic family, logic [KEY_W-1:0] key,
                                          hem_cmd_t pending[$], longint unsigned edge_cycle,
                                          ref answer_t answers[$]);
    logic [NH_W-1:0] base[route_key_t];
    bit removable[route_key_t];
    hem_cmd_t relevant[$];
    bit forced[$];
    int optional[$];
    addr_t address = to_addr(family, key);
    int unsigned combos;
    bit decided = 1'b0;

    foreach (pending[i]) if (posted_status(pending[i], edge_cycle) >= 0) decided = 1'b1;
    if (!decided || vrf >= VRFS) begin
      model.answer_set(vrf, family, key, pending, answers);
      return;
    end

    port_decided++;
    answers.delete();
    foreach (pending[i]) begin
      int status = posted_status(pending[i], edge_cycle);
      if (!contains(to_addr(family, pending[i].prefix), int'(pending[i].len), address)) continue;
      if (status >= 0 && status != ST_SUCCESS && status != ST_PARTIAL) continue;
      relevant.push_back(pending[i]);
      forced.push_back(status == ST_SUCCESS);
      if (status != ST_SUCCESS) optional.push_back(relevant.size() - 1);
      if (pending[i].opcode != OP_INSERT) begin
        removable[{pending[i].len, address & len_mask(int'(pending[i].len))}] = 1'b1;
      end
    end
    if (model.tables.exists(model.table_id(vrf, family))) begin
      model.tables[model.table_id(vrf, family)].longest_matching(address, base, removable);
    end

    combos = (optional.size() <= 6) ? (1 << optional.size()) : optional.size() + 1;
    for (int unsigned c = 0; c < combos; c++) begin
      logic [NH_W-1:0] trial[route_key_t];
      bit chosen[$] = forced;
      answer_t answer;
      bit seen = 1'b0;
      foreach (optional[k]) chosen[optional[k]] = (optional.size() <= 6) ? c[k] : (k < c);
      trial = base;
      foreach (relevant[i]) begin
        route_key_t key_i;
        if (!chosen[i]) continue;
        key_i = {relevant[i].len, address & len_mask(int'(relevant[i].len))};
        if (relevant[i].opcode == OP_INSERT) trial[key_i] = relevant[i].next_hop;
        else if (trial.exists(key_i)) trial.delete(key_i);
      end
      answer = best_answer(trial);
      foreach (answers[j]) if (answers[j] == answer) seen = 1'b1;
      if (!seen) answers.push_back(answer);
    end
  endfunction

  // ACCEPT AND RESPONSE CHECKS
  // A command's window opens when the read of its ring entry is accepted
  // on the AXI4 port, because no write wave of it can be taken earlier. A
  // lookup accepted before that edge gets the committed table only.
  function automatic void lane_accepts();
    for (int l = 0; l < LANES; l++) begin
      hem_ref_lookup lookup;
      hem_cmd_t pending[$];
      if (!sample_accept[l]) continue;
      lookup = new(sample_req[l], sample_cycle);
      collect_pending(int'(sample_req[l].vrf), sample_req[l].family, pending);
      port_answer_set(int'(sample_req[l].vrf), sample_req[l].family, sample_req[l].key, pending,
                      sample_cycle, lookup.answers);
      expected[l].push_back(lookup);
    end
  endfunction

  function automatic void lane_responses();
    for (int l = 0; l < LANES; l++) begin
      if (sample_rsp[l] && !sample_reset) begin
        if (expected[l].size() == 0) begin
          fail(
              $sformatf(
              "lane %0d: response with no lookup outstanding, tag 0x%04h", l, sample_rsp_data[l].tag
              ));
        end else begin
          hem_ref_lookup lookup = expected[l].pop_front();
          int unsigned latency = int'(sample_cycle - lookup.accept_cycle);
          answer_t seen = '{
              status: sample_rsp_data[l].status,
              length: sample_rsp_data[l].length,
              next_hop: sample_rsp_data[l].next_hop
          };
          lookups_checked++;
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (latency != LATENCY) begin
            fail($sformatf(
                 "lane %0d: tag 0x%04h answered after %0d cycles, expected %0d",
                 l,
                 lookup.req.tag,
                 latency,
                 LATENCY
                 ));
          end
          if (sample_rsp_data[l].tag != lookup.req.tag) begin
            fail($sformatf(
                 "lane %0d: tag 0x%04h, expected 0x%04h (order or loss)",
                 l,
                 sample_rsp_data[l].tag,
                 lookup.req.tag
                 ));
          end else if (!lookup.allows(seen)) begin
            fail($sformatf(
                 "lane %0d: vrf %0d family %0d key %032h: seen %s, expected %s",
                 l,
                 lookup.req.vrf,
                 lookup.req.family,
                 lookup.req.key,
                 answer_str(
                     seen
                 ),
                 lookup.expected_str()
                 ));
          end else if (latency == LATENCY) begin
            pass();
          end
        end
      end
      if (expected[l].size() != 0 && sample_cycle - expected[l][0].accept_cycle > LATENCY) begin
        hem_ref_lookup lost = expected[l].pop_front();
        fail($sformatf(
             "lane %0d: tag 0x%04h accepted at %0d got no response",
             l,
             lost.req.tag,
             lost.accept_cycle
             ));
      end
    end
  endfunction

  function automatic void lane_traffic();
    if (!traffic_on) return;
    for (int l = 0; l < LANES; l++) begin
      while (lane_q[l].size() < traffic_depth) lane_q[l].push_back(gen.random_req(l));
    end
  endfunction

  function automatic void lanes_clear();
    for (int l = 0; l < LANES; l++) begin
      lane_q[l].delete();
      expected[l].delete();
    end
    cpl_seen.delete();
  endfunction

  task automatic measure_start();
    measure_cycles = 0;
    for (int l = 0; l < LANES; l++) measure_accepts[l] = 0;
    latency_min = '1;
    latency_max = 0;
    measure_on  = 1'b1;
  endtask

  // Returns the worse lane accept rate in parts per thousand.
  function automatic int unsigned measure_stop(string what);
    int unsigned worst = 1000;
    measure_on = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      int unsigned permille = (measure_cycles == 0) ? 0 :
          int'((measure_accepts[l] * 1000) / measure_cycles);
      if (permille < worst) worst = permille;
      $display("MEASURE %s: lane %0d accepted %0d of %0d cycles (%0d.%01d%%)", what, l,
               measure_accepts[l], measure_cycles, permille / 10, permille % 10);
    end
    $display("MEASURE %s: lookup latency min %0d max %0d cycles", what, latency_min, latency_max);
    return worst;
  endfunction

  // LOOKUP TARGETS
  // Over the window just measured, every lane accepts in nine cycles of
  // every ten, and every lookup takes the same latency of at most 40
  // cycles. Order and loss are checked per lookup as it leaves.
  localparam int unsigned LATENCY_TARGET = 40;

  function automatic void lookup_targets(string what);
    bit rate_met = measure_cycles >= FRAME;
    bit latency_met = latency_min == latency_max && latency_max <= LATENCY_TARGET;
    for (int l = 0; l < LANES; l++) begin
      if (measure_accepts[l] < 9 * (measure_cycles / FRAME)) rate_met = 1'b0;
    end
    $display("TARGET %s: lanes accept in 9 cycles of 10 (%s), latency fixed and at most %0d cycles (%s)",
             what, target_text(rate_met), LATENCY_TARGET, target_text(latency_met));
    if (!rate_met) begin
      fail($sformatf("%s: lanes accepted %0d and %0d of %0d cycles, fewer than 9 in 10", what,
                     measure_accepts[0], measure_accepts[1], measure_cycles));
    end else begin
      pass();
    end
    if (!latency_met) begin
      fail($sformatf("%s: lookup latency from %0d to %0d cycles, target fixed and at most %0d",
                     what, latency_min, latency_max, LATENCY_TARGET));
    end else begin
      pass();
    end
  endfunction
