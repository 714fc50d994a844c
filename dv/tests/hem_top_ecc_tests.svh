  // The flip buffer is wider than any stored word, so assignments from it
  // truncate on purpose.
  /* verilator lint_off WIDTHTRUNC */

  // Dispatch number of a test, found by name so that tests appended to the
  // list keep working wherever they land in it.
  function automatic int unsigned test_number(string name);
    foreach (all_tests[i]) if (all_tests[i] == name) return i + 1;
    return 0;
  endfunction

  // FAULT INJECTION
  // A flip is armed for one memory of one lane. At the falling edge before
  // the write of the targeted word, the RAM wrapper's write data is forced to
  // the flipped word for that edge only, so only the lane's own replica
  // stores the error.
  localparam int unsigned INJECT_W = 4096;

  typedef enum int unsigned {
    TARGET_NODE,
    TARGET_ROOT,
    TARGET_DEFAULT
  } inject_target_e;

  typedef struct {
    bit             armed;
    inject_target_e target;
    int unsigned    lane;
    int unsigned    stage;
    int unsigned    family;
    bit             any_address;
    int unsigned    address;
    int unsigned    flips;  // 1 or 2 bits, in one granule
  } inject_t;

  localparam int unsigned BOTH_LANES = LANES;  // lane value that flips both replicas alike

  inject_t         inject;
  bit              inject_skip = 1'b0;  // leave node writes of this word unflipped
  logic [INJECT_W-1:0] inject_skip_word;
  int unsigned     inject_pair = 0;  // replicas flipped so far by a both-lane flip
  int unsigned     inject_hits = 0;
  int unsigned     inject_hit_address;
  int unsigned     inject_hit_bits[2];
  int unsigned     inject_granule;

  function automatic void inject_arm(inject_target_e target, int unsigned lane, int unsigned stage,
                                     int unsigned family, bit any_address, int unsigned address,
                                     int unsigned flips);
    inject = '{armed: 1'b1, target: target, lane: lane, stage: stage, family: family,
               any_address: any_address, address: address, flips: flips};
    inject_pair = 0;
  endfunction

  function automatic bit inject_match(inject_target_e target, int unsigned lane,
                                      int unsigned stage, int unsigned family, bit write,
                                      int unsigned address);
    return inject.armed && rst_n && write && inject.target == target &&
        (inject.lane == lane || inject.lane == BOTH_LANES) &&
        (target != TARGET_NODE || (inject.stage == stage && inject.family == family)) &&
        (inject.any_address || inject.address == address);
  endfunction

  // Data width of a stored word of the given total width, from the layout of
  // data bits followed by the check bits of each granule.
  function automatic int unsigned word_data_w(int unsigned total_w);
    for (int unsigned data_w = 1; data_w < total_w; data_w++) begin
      if (data_w + secded_word_check_w(data_w) == total_w) return data_w;
    end
    return 0;
  endfunction

  // Position of bit n of granule g's codeword (data, then check bits).
  function automatic int unsigned granule_bit(int unsigned data_w, int unsigned granule,
                                              int unsigned n);
    int unsigned granule_w = secded_granule_w(data_w, granule);
    int unsigned check_base = data_w;
    if (n < granule_w) return granule * SECDED_GRANULE_W + n;
    for (int unsigned g = 0; g < granule; g++) begin
      check_base += secded_check_w(secded_granule_w(data_w, g));
    end
    return check_base + n - granule_w;
  endfunction

  function automatic logic [INJECT_W-1:0] inject_apply(logic [INJECT_W-1:0] word,
                                                       int unsigned total_w, int unsigned address);
    int unsigned data_w = word_data_w(total_w);
    int unsigned granule;
    int unsigned code_w;
    int unsigned first;
    int unsigned second;
    logic [INJECT_W-1:0] flipped = word;

    // The second replica of a both-lane flip takes the same bits
    if (inject.lane == BOTH_LANES && inject_pair == 1) begin
      inject_pair = 0;
      inject.armed = 1'b0;
      flipped[inject_hit_bits[0]] = !flipped[inject_hit_bits[0]];
      if (inject.flips == 2) flipped[inject_hit_bits[1]] = !flipped[inject_hit_bits[1]];
      return flipped;
    end
    if (inject.lane == BOTH_LANES) inject_pair = 1;
    else inject.armed = 1'b0;
    inject_hits++;
    inject_hit_address = address;
    if (data_w == 0) begin
      fail($sformatf("fault injection: a %0d-bit word does not fit the SECDED layout", total_w));
      return word;
    end
    granule = $urandom_range(secded_granules(data_w) - 1);
    code_w = secded_granule_w(data_w, granule) + secded_check_w(secded_granule_w(data_w, granule));
    first = $urandom_range(code_w - 1);
    second = (first + 1 + $urandom_range(code_w - 2)) % code_w;
    inject_granule = granule;
    inject_hit_bits[0] = granule_bit(data_w, granule, first);
    inject_hit_bits[1] = granule_bit(data_w, granule, second);
    flipped[inject_hit_bits[0]] = !flipped[inject_hit_bits[0]];
    if (inject.flips == 2) flipped[inject_hit_bits[1]] = !flipped[inject_hit_bits[1]];
    note($sformatf(
         "flip %0d bit(s) of a %0d-bit word at address %0d: bits %0d%s, granule %0d",
         inject.flips,
         data_w,
         address,
         inject_hit_bits[0],
         (inject.flips == 2) ? $sformatf(" and %0d", inject_hit_bits[1]) : "",
         granule
         ));
    return flipped;
  endfunction

  `define HEM_NODE_RAM(l, s, f) dut.g_lane[l].u_lane.g_stage[s].g_used.u_stage.g_family[f].g_mem.u_mem.u_ram
  `define HEM_ROOT_RAM(l) dut.g_lane[l].u_lane.u_ingress.u_root_table
  `define HEM_DEFAULT_RAM(l) dut.g_lane[l].u_lane.u_result.u_default_table
  `define HEM_ROOT_MIRROR(l) dut.g_lane[l].u_lane.u_ingress.root_mirror

  for (genvar l = 0; l < LANES; l++) begin : g_inject
    logic [INJECT_W-1:0] root_word;
    logic [INJECT_W-1:0] default_word;

    always @(negedge clk) begin
      if (inject_match(
              TARGET_ROOT,
              l,
              0,
              0,
              `HEM_ROOT_RAM(l).en_i && `HEM_ROOT_RAM(l).write_i,
              int'(`HEM_ROOT_RAM(l).addr_i)
          )) begin
        root_word = inject_apply(INJECT_W'(`HEM_ROOT_RAM(l).wdata_i), $bits(`HEM_ROOT_RAM(l).wdata_i),
                                 int'(`HEM_ROOT_RAM(l).addr_i));
        force `HEM_ROOT_RAM(l).wdata_i = root_word;
        @(posedge clk);
        #1;
        release `HEM_ROOT_RAM(l).wdata_i;
      end
    end

    always @(negedge clk) begin
      if (inject_match(
              TARGET_DEFAULT,
              l,
              0,
              0,
              `HEM_DEFAULT_RAM(l).en_i && `HEM_DEFAULT_RAM(l).write_i,
              int'(`HEM_DEFAULT_RAM(l).addr_i)
          )) begin
        default_word = inject_apply(
            INJECT_W'(`HEM_DEFAULT_RAM(l).wdata_i), $bits(`HEM_DEFAULT_RAM(l).wdata_i),
            int'(`HEM_DEFAULT_RAM(l).addr_i));
        force `HEM_DEFAULT_RAM(l).wdata_i = default_word;
        @(posedge clk);
        #1;
        release `HEM_DEFAULT_RAM(l).wdata_i;
      end
    end

    for (genvar s = 0; s < CFG.stages; s++) begin : g_stage
      for (genvar f = 0; f < 2; f++) begin : g_family
        if (has_memory(CFG, 1'(f), s)) begin : g_mem
          logic [INJECT_W-1:0] node_word;

          always @(negedge clk) begin
            if (inject_match(
                    TARGET_NODE,
                    l,
                    s,
                    f,
                    `HEM_NODE_RAM(l, s, f).en_i && `HEM_NODE_RAM(l, s, f).write_i,
                    int'(`HEM_NODE_RAM(l, s, f).addr_i)
                ) && !(inject_skip &&
                       INJECT_W'(`HEM_NODE_RAM(l, s, f).wdata_i) == inject_skip_word)) begin
              node_word = inject_apply(
                  INJECT_W'(`HEM_NODE_RAM(l, s, f).wdata_i), $bits(`HEM_NODE_RAM(l, s, f).wdata_i),
                  int'(`HEM_NODE_RAM(l, s, f).addr_i));
              force `HEM_NODE_RAM(l, s, f).wdata_i = node_word;
              @(posedge clk);
              #1;
              release `HEM_NODE_RAM(l, s, f).wdata_i;
            end
          end
        end
      end
    end
  end

  // Root entry of a VRF and family as the lane's root table holds it.
  function automatic hem_root_t root_of(int unsigned lane, int unsigned vrf, logic family);
    int unsigned address = int'(family) * VRFS + vrf;
    return (lane == 0) ? `HEM_ROOT_MIRROR(0)[address] : `HEM_ROOT_MIRROR(1)[address];
  endfunction

  // Node as written, from the testbench copy kept by the level memory. Both
  // replicas are written alike, so lane 0's copy serves both lanes. The
  // stages listed are those of the reduced configuration.
  `define HEM_MIRROR(s, f) dut.g_lane[0].u_lane.g_stage[s].g_used.u_stage.g_family[f].g_mem.u_mem.mirror

  function automatic hem_node_t written_node(int unsigned stage, logic family, int unsigned ptr);
    case ({family, 3'(stage)})
      {FAM_V4, 3'd2}: return `HEM_MIRROR(2, 0)[ptr];
      {FAM_V4, 3'd3}: return `HEM_MIRROR(3, 0)[ptr];
      {FAM_V4, 3'd4}: return `HEM_MIRROR(4, 0)[ptr];
      {FAM_V4, 3'd5}: return `HEM_MIRROR(5, 0)[ptr];
      {FAM_V4, 3'd6}: return `HEM_MIRROR(6, 0)[ptr];
      {FAM_V4, 3'd7}: return `HEM_MIRROR(7, 0)[ptr];
      {FAM_V6, 3'd0}: return `HEM_MIRROR(0, 1)[ptr];
      {FAM_V6, 3'd1}: return `HEM_MIRROR(1, 1)[ptr];
      {FAM_V6, 3'd2}: return `HEM_MIRROR(2, 1)[ptr];
      {FAM_V6, 3'd3}: return `HEM_MIRROR(3, 1)[ptr];
      {FAM_V6, 3'd4}: return `HEM_MIRROR(4, 1)[ptr];
      {FAM_V6, 3'd5}: return `HEM_MIRROR(5, 1)[ptr];
      {FAM_V6, 3'd6}: return `HEM_MIRROR(6, 1)[ptr];
      default: return `HEM_MIRROR(7, 1)[ptr];
    endcase
  endfunction

  `undef HEM_MIRROR
  `undef HEM_NODE_RAM
  `undef HEM_ROOT_RAM
  `undef HEM_DEFAULT_RAM
  `undef HEM_ROOT_MIRROR

  // EXPECTED ERRORS
  // Lookups of a listed VRF and family on a lane get the error answer in
  // place of the model's, or in addition to it while a repair may land.
  localparam answer_t ERROR_ANSWER = '{status: RSP_ERROR, length: '0, next_hop: '0};

  typedef enum int unsigned {
    ERR_ONLY,
    ERR_OR_MODEL
  } error_mode_e;

  error_mode_e     error_expected  [LANES][int];

  // A node word with flips: lookups of its family whose search reads it
  typedef struct {
    bit          valid;
    int unsigned vrf;
    logic        family;
    int unsigned stage;
    int unsigned ptr;
  } error_node_t;

  error_node_t     error_node      [LANES];

  // Whether a lookup's search reads the given node word, found by walking
  // the written nodes from the VRF's root.
  function automatic bit path_reads(hem_req_t req, int unsigned stage, int unsigned ptr);
    hem_root_t root = root_of(0, int'(req.vrf), req.family);
    logic [ADDR_W-1:0] key = (req.family == FAM_V6) ? req.key[KEY_W-1-:ADDR_W] :
        ADDR_W'(req.key[31:0]);
    int unsigned at = int'(root.ptr);
    if (!root.valid || req.vrf >= VRFS) return 1'b0;
    for (int unsigned s = root.stage; s < CFG.stages; s++) begin
      hem_node_t node = written_node(s, req.family, at);
      if (s == stage) return at == ptr;
      if (s + 1 < CFG.stages) at = int'(node.children[node_rank(node, key, '1)]);
    end
    return 1'b0;
  endfunction
  longint unsigned overridden_upto [LANES] = '{0, 0};
  longint unsigned error_responses [LANES] = '{0, 0};

  always @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < expected[l].size(); i++) begin
        automatic hem_ref_lookup lookup = expected[l][i];
        automatic int id = model.table_id(int'(lookup.req.vrf), lookup.req.family);
        if (lookup.accept_cycle <= overridden_upto[l]) continue;
        overridden_upto[l] = lookup.accept_cycle;
        if (error_node[l].valid && lookup.req.vrf == error_node[l].vrf &&
            lookup.req.family == error_node[l].family &&
            path_reads(lookup.req, error_node[l].stage, error_node[l].ptr)) begin
          lookup.answers.delete();
          lookup.answers.push_back(ERROR_ANSWER);
          continue;
        end
        if (!error_expected[l].exists(id)) continue;
        if (error_expected[l][id] == ERR_ONLY) lookup.answers.delete();
        lookup.answers.push_back(ERROR_ANSWER);
      end
    end
  end

  function automatic void errors_clear();
    for (int l = 0; l < LANES; l++) begin
      error_expected[l].delete();
      error_node[l].valid = 1'b0;
    end
  endfunction

  // SPECIAL COMPLETIONS
  // The reference model knows no cap, reservation or ECC status. A command
  // whose status the test predicts is listed by cookie, and its completion
  // write is taken off the host memory's event queue before the common
  // monitor sees it, with the same ring checks.
  int special_status[longint unsigned];
  longint unsigned special_done[longint unsigned];  // completion cycle, by cookie

  function automatic void expect_status(hem_cmd_t cmd, int status);
    special_status[cmd.cookie] = status;
  endfunction

  function automatic void special_completion(int unsigned p, mem_event_t ev);
    hem_cpl_t cpl = hem_cpl_t'(ev.data);
    int unsigned index = int'((ev.addr - cpl_base[p]) >> 4);
    int want = special_status[cpl.cookie];
    hem_ref_cmd record;

    special_status.delete(cpl.cookie);
    if (index != hw_cpl_index[p]) begin
      fail($sformatf(
           "partition %0d: completion written at index %0d, expected %0d", p, index, hw_cpl_index[p]
           ));
    end
    if (submitted[p].size() == 0 || submitted[p][0].cmd.cookie != cpl.cookie) begin
      fail($sformatf("partition %0d: completion 0x%016h out of order", p, cpl.cookie));
      return;
    end
    if (cpl.partition != 8'(p) || cpl.phase != hw_phase[p] || cpl.rsvd != '0) begin
      fail($sformatf(
           "partition %0d: completion fields partition %0d phase %0d reserved 0x%h",
           p,
           cpl.partition,
           cpl.phase,
           cpl.rsvd
           ));
    end
    record = submitted[p].pop_front();
    record.status = int'(cpl.status);
    record.done_cycle = ev.cycle;
    special_done[cpl.cookie] = ev.cycle;
    if (record.status != want) begin
      fail($sformatf(
           "partition %0d: %s: status %0d (%s), expected %0d (%s)",
           p,
           cmd_str(
               record.cmd
           ),
           record.status,
           status_name(
               record.status
           ),
           want,
           status_name(
               want
           )
           ));
      // Keep the model with the design so that later lookups stay meaningful
      if (record.status == ST_SUCCESS) void'(model.complete(p, record.cmd, ST_SUCCESS));
    end else begin
      pass();
    end
    status_count[record.status&15]++;
    cpl_latency[p].push_back(int'(record.done_cycle - record.doorbell_cycle));
    unread[p].push_back(record);
    stored_count[p]++;
    completions_seen++;
    hw_cpl_index[p] = (hw_cpl_index[p] + 1) % cpl_size[p];
    if (hw_cpl_index[p] == 0) hw_phase[p] = !hw_phase[p];
  endfunction

  // Runs between the rising edge, where the host memory logs its events,
  // and the falling edge, where the common monitor reads them.
  always @(posedge clk) begin
    #(HALF_PERIOD - 1);
    if (rst_n && special_status.num() != 0) begin
      automatic mem_event_t kept[$];
      while (u_mem.events.size() != 0) begin
        automatic mem_event_t ev = u_mem.events.pop_front();
        automatic int p = cpl_ring_of(ev.addr);
        automatic hem_cpl_t cpl = hem_cpl_t'(ev.data);
        if (ev.kind == EV_WRITE && p >= 0 && special_status.exists(cpl.cookie)) begin
          special_completion(p, ev);
        end else begin
          kept.push_back(ev);
        end
      end
      u_mem.events = kept;
    end
  end

  // PER-VRF COUNT MODEL
  // Responses are counted per VRF over both lanes as they leave the block.
  // Hit and default count as hits. VRFs beyond the configured number are
  // not counted.
  typedef struct packed {
    logic [63:0] hit;
    logic [63:0] miss;
    logic [63:0] error;
  } vrf_counts_t;

  // Responses of the last few cycles, so that counts can be taken back to
  // the snapshot cycle, which is known only once the write response rises.
  typedef struct {
    longint unsigned cycle;
    int unsigned     vrf;
    hem_rsp_status_e status;
  } counted_event_t;

  vrf_counts_t    counted      [int];
  int unsigned    lookups_by_table[LANES][int];  // responses per lane and table id
  counted_event_t recent_events[$];
  int unsigned response_vrf [LANES][$];  // table id of each lookup in flight

  function automatic vrf_counts_t counts_of(int unsigned vrf);
    if (!counted.exists(int'(vrf))) return '{hit: 0, miss: 0, error: 0};
    return counted[int'(vrf)];
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      counted.delete();
      for (int l = 0; l < LANES; l++) begin
        response_vrf[l].delete();
        lookups_by_table[l].delete();
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (sample_accept[l]) begin
          response_vrf[l].push_back(model.table_id(int'(sample_req[l].vrf), sample_req[l].family));
        end
        if (sample_rsp[l] && !sample_reset && response_vrf[l].size() != 0) begin
          automatic int id = int'(response_vrf[l].pop_front());
          automatic int unsigned vrf = id / 2;
          automatic vrf_counts_t counts = counts_of(vrf);
          lookups_by_table[l][id] = lookups_by_table[l].exists(id) ? lookups_by_table[l][id] + 1 : 1;
          if (vrf < VRFS) begin
            case (sample_rsp_data[l].status)
              RSP_HIT, RSP_DEFAULT: counts.hit++;
              RSP_MISS: counts.miss++;
              default: counts.error++;
            endcase
            counted[int'(vrf)] = counts;
            recent_events.push_back('{cycle: sample_cycle, vrf: vrf,
                                      status: sample_rsp_data[l].status});
          end
          if (sample_rsp_data[l].status == RSP_ERROR) error_responses[l]++;
        end
      end
    end
  end


  // The scrubber is stopped so that it cannot repair a planted word while
  // a test still expects the error.
  localparam int unsigned REG_SCRUB_CTRL = 'h080;

  task automatic ecc_setup();
    reg_write(REG_SCRUB_CTRL, 32'h0);
  endtask

  // ECC ON THE LOOKUP PATH
  localparam logic [31:0] IRQ_ECC = 32'h8;

  task automatic expect_irq_ecc(bit set, string when);
    logic [31:0] data;
    reg_read(REG_IRQ_STATUS, data);
    if (data[3] != set) begin
      fail($sformatf("%s: IRQ_STATUS 0x%08h, ECC bit expected %0d", when, data, set));
    end else begin
      pass();
    end
  endtask

  localparam int unsigned REG_ECC_LOG_STATUS = 'h060;
  localparam int unsigned REG_ECC_LOG_WORD = 'h064;
  localparam int unsigned REG_ECC_LOG_SYNDROME = 'h068;
  localparam int unsigned REG_ECC_CORRECTED = 'h06C;
  localparam int unsigned REG_ECC_UNCORRECTABLE = 'h070;
  localparam int unsigned REG_FAULT_VRF = 'h074;
  localparam int unsigned REG_FAULT_STATUS = 'h078;
  localparam int unsigned REG_FAULT_LAST = 'h07C;
  localparam logic [31:0] IRQ_FAULT = 32'h40;
  localparam int unsigned SOURCE_ROOT = 17;
  localparam int unsigned SOURCE_DEFAULT = 18;

  task automatic ecc_clear();
    reg_write(REG_ECC_LOG_STATUS, 32'h1);
    reg_write(REG_ECC_CORRECTED, 32'h0);
    reg_write(REG_ECC_UNCORRECTABLE, 32'h0);
    reg_write(REG_IRQ_STATUS, IRQ_ECC);
  endtask

  // Counts of one case: every lookup on the flipped lane reads the word
  // once, and nothing else read by lookups has an error.
  task automatic ecc_registers(inject_target_e target, int unsigned lane, logic family,
                               int unsigned vrf, int unsigned flips, int unsigned reads,
                               int unsigned stage);
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    logic [31:0] status;
    logic [31:0] word;
    logic [31:0] syndrome;
    int unsigned source = (target == TARGET_ROOT) ? SOURCE_ROOT :
        (target == TARGET_DEFAULT) ? SOURCE_DEFAULT : class_of(family, stage);
    int unsigned address = (target == TARGET_NODE) ? inject_hit_address :
        int'(family) * VRFS + vrf;
    string what = $sformatf("%0d flips in the %s of vrf %0d family %0d lane %0d", flips,
                            target_name(target), vrf, family, lane);

    reg_read(REG_ECC_CORRECTED, corrected);
    reg_read(REG_ECC_UNCORRECTABLE, uncorrectable);
    if (corrected != ((flips == 1) ? reads : 0) || uncorrectable != ((flips == 2) ? reads : 0))
    begin
      fail($sformatf("%s: ECC_CORRECTED %0d ECC_UNCORRECTABLE %0d, %0d lookups read the word",
                     what, corrected, uncorrectable, reads));
    end else begin
      pass();
    end

    reg_read(REG_ECC_LOG_STATUS, status);
    reg_read(REG_ECC_LOG_WORD, word);
    reg_read(REG_ECC_LOG_SYNDROME, syndrome);
    if (flips == 1) begin
      if (status[0]) fail($sformatf("%s: ECC_LOG_STATUS 0x%08h after a single flip", what, status));
      else pass();
    end else if (!status[0] || status[1] != (reads > 1) || status[4] != 1'(lane) ||
                 status[12:8] != 5'(source) || word[16:0] != 17'(address) ||
                 syndrome[8] != 1'b0 || syndrome[7:0] == '0 ||
                 syndrome[20:16] != 5'(inject_granule)) begin
      fail($sformatf(
           "%s: log status 0x%08h word 0x%08h syndrome 0x%08h, expected source %0d word %0d granule %0d",
           what,
           status,
           word,
           syndrome,
           source,
           address,
           inject_granule
           ));
    end else begin
      pass();
    end
  endtask

  function automatic string target_name(inject_target_e target);
    case (target)
      TARGET_NODE: return "leaf";
      TARGET_ROOT: return "root table";
      default: return "default table";
    endcase
  endfunction

  function automatic route_t first_route(int unsigned vrf, logic family);
    if (family == FAM_V4) return r4(vrf, ip4(10, vrf % 256, 0, 0), 16, 20'(16'hA000 + vrf));
    return r6(vrf, 128'h2001_0db8 << 96 | 128'(vrf) << 80, 48, 20'(16'hB000 + vrf));
  endfunction

  function automatic route_t second_route(int unsigned vrf, logic family);
    if (family == FAM_V4) return r4(vrf, ip4(10, vrf % 256, 7, 0), 24, 20'(16'hC000 + vrf));
    return r6(vrf, 128'h2001_0db8 << 96 | 128'(vrf) << 80 | 128'h7 << 64, 64, 20'(16'hD000 + vrf));
  endfunction

  function automatic void insert_route(int unsigned p, route_t route);
    ins(p, route.vrf, route.family, route.prefix, route.len, route.next_hop);
  endfunction

  // Stores one word of a fresh VRF with the flips in one lane's replica and
  // returns once the command that wrote it has completed. Returns 0 when the
  // word was not written.
  task automatic plant_error(inject_target_e target, int unsigned lane, logic family,
                             int unsigned vrf, int unsigned flips, output bit planted);
    int unsigned hits_before = inject_hits;
    hem_root_t root;
    planted = 1'b0;

    case (target)
      TARGET_ROOT: begin
        inject_arm(TARGET_ROOT, lane, 0, 0, 1'b0, int'(family) * VRFS + vrf, flips);
        insert_route(0, first_route(vrf, family));
        wait_commands();
      end
      TARGET_DEFAULT: begin
        insert_route(0, first_route(vrf, family));
        wait_commands();
        inject_arm(TARGET_DEFAULT, lane, 0, 0, 1'b0, int'(family) * VRFS + vrf, flips);
        ins(0, vrf, family, '0, 0, 20'(16'hE000 + vrf));
        wait_commands();
      end
      default: begin
        insert_route(0, first_route(vrf, family));
        wait_commands();
        root = root_of(lane, vrf, family);
        if (!root.valid) begin
          fail($sformatf("vrf %0d family %0d has no valid root after an insert", vrf, family));
          return;
        end
        inject_arm(TARGET_NODE, lane, int'(root.stage), int'(family), 1'b1, 0, flips);
        insert_route(0, second_route(vrf, family));
        wait_commands();
        root = root_of(lane, vrf, family);
        if (inject_hits != hits_before && (!root.valid || int'(root.ptr) != inject_hit_address)) begin
          fail($sformatf(
               "vrf %0d family %0d: the flipped word %0d is not the root leaf %0d",
               vrf,
               family,
               inject_hit_address,
               root.ptr
               ));
          return;
        end
      end
    endcase
    inject.armed = 1'b0;
    if (inject_hits == hits_before) begin
      fail($sformatf(
           "%s of vrf %0d family %0d: no write to flip in lane %0d", target_name(target), vrf,
           family, lane));
      return;
    end
    planted = 1'b1;
  endtask

  // One flipped word per case, each in a VRF of its own, swept on both
  // lanes. A double flip gives error on its own lane only and a single flip
  // the right answer on both.
  task automatic ecc_lookup_cases(int unsigned flips, int unsigned first_vrf);
    int unsigned vrf = first_vrf;
    for (int t = 0; t < 3; t++) begin
      for (int f = 0; f < 2; f++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          inject_target_e target = inject_target_e'(t);
          logic family = 1'(f);
          longint unsigned errors_seen[LANES];
          bit planted;

          plant_error(target, lane, family, vrf, flips, planted);
          ecc_clear();
          if (planted) begin
            if (flips == 2) error_expected[lane][model.table_id(vrf, family)] = ERR_ONLY;
            errors_seen = error_responses;
            sweep('{vrf}, 6);
            errors_seen[0] = error_responses[0] - errors_seen[0];
            errors_seen[1] = error_responses[1] - errors_seen[1];
            if (errors_seen[1-lane] != 0 || (flips == 2) != (errors_seen[lane] != 0)) begin
              fail($sformatf(
                   "%0d flips in the %s of vrf %0d family %0d, lane %0d: %0d and %0d error responses on lanes 0 and 1",
                   flips,
                   target_name(
                       target
                   ),
                   vrf,
                   family,
                   lane,
                   errors_seen[0],
                   errors_seen[1]
                   ));
            end else begin
              pass();
            end
            expect_irq_ecc(flips == 2, $sformatf("%0d flips in the %s", flips, target_name(target)));
            ecc_registers(target, lane, family, vrf, flips,
                          lookups_by_table[lane][model.table_id(vrf, family)],
                          int'(root_of(lane, vrf, family).stage));
            errors_clear();
          end
          vrf++;
        end
      end
    end
  endtask

  task automatic test_ecc_lookup_single();
    start_test();
    ecc_setup();
    ecc_lookup_cases(1, 100);
  endtask

  task automatic test_ecc_lookup_double();
    start_test();
    ecc_setup();
    ecc_lookup_cases(2, 120);
  endtask

  // ERRORS BELOW THE ROOT
  // A VRF is grown by random inserts until its root sits at the target
  // stage or above. A flip is then armed on the target stage of one lane,
  // and inserts go on until the engine writes a word there. Lookups whose
  // search reads that word must answer error on that lane only.
  function automatic route_t grow_route(int unsigned vrf, logic family);
    int unsigned len = (family == FAM_V4) ? $urandom_range(32, 16) : $urandom_range(64, 32);
    addr_t prefix = gen.random_address(family) & len_mask(len);
    return '{vrf: vrf, family: family, prefix: to_key(family, prefix, '0), len: len,
             next_hop: 20'($urandom())};
  endfunction

  task automatic grow_until(int unsigned vrf, logic family, int unsigned limit, output bit done);
    int unsigned count = 0;
    done = 1'b0;
    while (count < limit) begin
      insert_route(0, grow_route(vrf, family));
      count++;
      wait_commands();
      if (inject_hits != 0 && !inject.armed) begin
        done = 1'b1;
        return;
      end
    end
  endtask

  task automatic ecc_stage_case(int unsigned vrf, logic family, int unsigned stage,
                                int unsigned lane, int unsigned flips);
    int unsigned grown = 0;
    bit done;
    hem_root_t root;
    longint unsigned errors_seen[LANES];

    // Deep enough
    root = root_of(0, vrf, family);
    while (!root.valid || root.stage > stage) begin
      for (int k = 0; k < 8; k++) insert_route(0, grow_route(vrf, family));
      grown += 8;
      wait_commands();
      root = root_of(0, vrf, family);
      if (grown > 600) begin
        fail($sformatf("family %0d: root still at stage %0d after %0d inserts", family,
                       root.stage, grown));
        return;
      end
    end

    // One write on the stage, flipped in one lane
    inject_hits = 0;
    inject_arm(TARGET_NODE, lane, stage, int'(family), 1'b1, 0, flips);
    grow_until(vrf, family, 200, done);
    settle_waves();
    inject.armed = 1'b0;
    if (!done) begin
      fail($sformatf("family %0d stage %0d: no write to flip", family, stage));
      return;
    end
    note($sformatf(
         "vrf %0d family %0d: %0d flips at stage %0d word %0d in lane %0d, root at stage %0d",
         vrf,
         family,
         flips,
         stage,
         inject_hit_address,
         lane,
         root_of(
             0, vrf, family
         ).stage
         ));

    if (flips == 2) begin
      error_node[lane] = '{valid: 1'b1, vrf: vrf, family: family, stage: stage,
                           ptr: inject_hit_address};
    end
    errors_seen = error_responses;
    sweep('{vrf}, 24);
    errors_seen[0] = error_responses[0] - errors_seen[0];
    errors_seen[1] = error_responses[1] - errors_seen[1];
    if (errors_seen[1-lane] != 0 || (flips == 1 && errors_seen[lane] != 0)) begin
      fail($sformatf(
           "%0d flips at stage %0d: %0d and %0d error responses on lanes 0 and 1",
           flips,
           stage,
           errors_seen[0],
           errors_seen[1]
           ));
    end else begin
      pass();
    end
    if (flips == 2 && errors_seen[lane] == 0) begin
      note($sformatf("stage %0d: no swept key read the flipped word %0d", stage,
                     inject_hit_address));
    end
    errors_clear();
  endtask

  // Each case grows a VRF of its own, because the engine reads the word
  // with flips in later commands.
  task automatic test_ecc_lookup_stages();
    int unsigned vrf = 140;
    start_test();
    ecc_setup();
    for (int f = 0; f < 2; f++) begin
      logic family = 1'(f);
      int unsigned deepest = (family == FAM_V4) ? CFG.stages - 3 : CFG.stages - 4;
      for (int unsigned stage = CFG.stages - 1; stage >= deepest; stage--) begin
        for (int unsigned flips = 1; flips <= 2; flips++) begin
          ecc_stage_case(vrf, family, stage, (stage + flips) % 2, flips);
          vrf++;
        end
      end
    end
  endtask

  // COMMANDS ON WORDS WITH ERRORS
  // FAULT_LAST is 0 until a VRF has been marked, given here as a last of -1
  task automatic expect_fault(int unsigned vrf, bit faulted, int unsigned count, int last,
                              string when);
    logic [31:0] data;
    reg_write(REG_FAULT_VRF, vrf);
    reg_read(REG_FAULT_STATUS, data);
    if (data[0] != faulted || data[28:16] != 13'(count)) begin
      fail($sformatf("%s: FAULT_STATUS 0x%08h for vrf %0d, expected flag %0d and %0d faulted",
                     when, data, vrf, faulted, count));
    end else begin
      pass();
    end
    reg_read(REG_FAULT_LAST, data);
    if (data != ((last < 0) ? 32'h0 : {1'b1, 19'd0, 12'(last)})) begin
      fail($sformatf("%s: FAULT_LAST 0x%08h, expected vrf %0d", when, data, last));
    end
  endtask

  task automatic expect_irq_fault(string when);
    logic [31:0] data;
    reg_read(REG_IRQ_STATUS, data);
    if (!data[6]) fail($sformatf("%s: IRQ_STATUS 0x%08h without FAULT", when, data));
    else pass();
    reg_write(REG_IRQ_STATUS, IRQ_FAULT);
  endtask

  // Expects ECC error and no change from a command
  function automatic void submit_refused(int unsigned p, hem_opcode_e opcode, logic family,
                                         int unsigned vrf, logic [KEY_W-1:0] prefix,
                                         int unsigned len);
    hem_cmd_t cmd = gen.make_cmd(opcode, family, vrf, prefix, len, 20'(vrf));
    expect_status(cmd, ST_ECC_ERROR);
    submit(p, cmd);
  endfunction

  // A leaf with two flipped bits in both replicas: lookups answer error on
  // both lanes, the command that reads the leaf completes with ECC error
  // before any write and the VRF is faulted, so every later command for it
  // is refused in both families until software clears the flag. The same
  // follows from a root entry with flips in both replicas. A leaf bad in
  // one replica only is read from the other (test ecc_insert_one_replica).
  task automatic test_ecc_command();
    hem_root_t root;
    int unsigned hits_before;
    start_test();
    ecc_setup();
    reg_write(REG_IRQ_ENABLE, IRQ_ECC);
    expect_irq_ecc(1'b0, "after init");
    expect_fault(170, 1'b0, 0, -1, "after init");

    // Leaf in both replicas
    insert_route(0, first_route(170, FAM_V4));
    insert_route(0, first_route(171, FAM_V4));
    wait_commands();
    root = root_of(0, 170, FAM_V4);
    hits_before = inject_hits;
    inject_arm(TARGET_NODE, BOTH_LANES, int'(root.stage), int'(FAM_V4), 1'b1, 0, 2);
    insert_route(0, second_route(170, FAM_V4));
    wait_commands();
    inject.armed = 1'b0;
    if (inject_hits == hits_before) fail("leaf of vrf 170: no write to flip");
    error_expected[0][model.table_id(170, FAM_V4)] = ERR_ONLY;
    error_expected[1][model.table_id(170, FAM_V4)] = ERR_ONLY;
    sweep('{170}, 4);
    expect_irq_ecc(1'b1, "lookups read an uncorrectable leaf");
    if (!irq) fail("irq_o low with IRQ_STATUS.ECC enabled and set");
    reg_write(REG_IRQ_STATUS, IRQ_ECC);
    expect_irq_ecc(1'b0, "IRQ_STATUS.ECC written with 1");
    expect_fault(170, 1'b0, 0, -1, "lookups fault no VRF");

    submit_refused(0, OP_INSERT, FAM_V4, 170, ip4(10, 170, 99, 0), 24);
    wait_commands();
    expect_fault(170, 1'b1, 1, 170, "insert into an uncorrectable leaf");
    expect_irq_fault("insert into an uncorrectable leaf");
    submit_refused(0, OP_DELETE, FAM_V4, 170, first_route(170, FAM_V4).prefix, 16);
    submit_refused(0, OP_INSERT, FAM_V6, 170, first_route(170, FAM_V6).prefix, 48);
    insert_route(0, second_route(171, FAM_V4));
    wait_commands();
    sweep('{170, 171}, 4);

    // Software clears the flag, and the other family works again
    reg_write(REG_FAULT_VRF, 170);
    reg_write(REG_FAULT_STATUS, 32'h1);
    expect_fault(170, 1'b0, 0, 170, "flag cleared");
    insert_route(0, first_route(170, FAM_V6));
    wait_commands();
    sweep('{170}, 4);
    errors_clear();

    // Root entry in both replicas
    hits_before = inject_hits;
    inject_arm(TARGET_ROOT, BOTH_LANES, 0, 0, 1'b0, int'(FAM_V4) * VRFS + 172, 2);
    insert_route(0, first_route(172, FAM_V4));
    wait_commands();
    inject.armed = 1'b0;
    if (inject_hits == hits_before) fail("root of vrf 172: no write to flip");
    error_expected[0][model.table_id(172, FAM_V4)] = ERR_ONLY;
    error_expected[1][model.table_id(172, FAM_V4)] = ERR_ONLY;
    sweep('{172}, 4);
    submit_refused(0, OP_INSERT, FAM_V4, 172, ip4(10, 172, 99, 0), 24);
    wait_commands();
    expect_fault(172, 1'b1, 1, 172, "insert under an uncorrectable root entry");
    sweep('{172}, 4);
    errors_clear();

    if (special_status.num() != 0) fail($sformatf("%0d predicted completions never seen",
                                                  special_status.num()));
  endtask

  // LOOKUP COUNTERS
  localparam int unsigned REG_CTR_VRF = 'h0A0;
  localparam int unsigned REG_CTR_CTRL = 'h0A4;
  localparam int unsigned REG_CTR_HIT_LO = 'h0A8;
  localparam int unsigned REG_CTR_HIT_HI = 'h0AC;
  localparam int unsigned REG_CTR_MISS_LO = 'h0B0;
  localparam int unsigned REG_CTR_MISS_HI = 'h0B4;
  localparam int unsigned REG_CTR_ERROR_LO = 'h0B8;
  localparam int unsigned REG_CTR_ERROR_HI = 'h0BC;
  localparam logic [31:0] CTR_SNAPSHOT = 32'h1;
  localparam logic [31:0] CTR_CLEAR = 32'h2;
  localparam int unsigned SNAPSHOT_TO_BVALID = 4;
  localparam int unsigned SNAPSHOT_MIN = 2;
  localparam int unsigned SNAPSHOT_MAX = 11;
  localparam int unsigned RECENT_CYCLES = 64;

  longint unsigned rsp_cycles[$];  // cycles with a response on either lane
  longint unsigned bvalid_rise = 0;
  longint unsigned last_snapshot_accept = 0;
  longint unsigned aw_accept = 0;
  longint unsigned w_accept = 0;
  bit              bvalid_before = 1'b0;

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_accept = cyc;
    if (s_axil_wvalid && s_axil_wready) w_accept = cyc;
    if (s_axil_bvalid && !bvalid_before) bvalid_rise = cyc;
    bvalid_before = s_axil_bvalid;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      recent_events.delete();
      rsp_cycles.delete();
    end else begin
      if ((sample_rsp[0] || sample_rsp[1]) && !sample_reset) rsp_cycles.push_back(sample_cycle);
      while (recent_events.size() != 0 && recent_events[0].cycle + RECENT_CYCLES < sample_cycle) begin
        void'(recent_events.pop_front());
      end
      while (rsp_cycles.size() != 0 && rsp_cycles[0] + RECENT_CYCLES < sample_cycle) begin
        void'(rsp_cycles.pop_front());
      end
    end
  end

  // Counts of the VRF made up of responses before the given cycle.
  function automatic vrf_counts_t counts_before(int unsigned vrf, longint unsigned cycle);
    vrf_counts_t counts = counts_of(vrf);
    foreach (recent_events[i]) begin
      if (recent_events[i].vrf != vrf || recent_events[i].cycle < cycle) continue;
      case (recent_events[i].status)
        RSP_HIT, RSP_DEFAULT: counts.hit--;
        RSP_MISS: counts.miss--;
        default: counts.error--;
      endcase
    end
    return counts;
  endfunction

  function automatic string counts_str(vrf_counts_t counts);
    return $sformatf("hit %0d miss %0d error %0d", counts.hit, counts.miss, counts.error);
  endfunction

  // Snapshot, or clear, of one VRF during any traffic. The snapshot cycle
  // is taken from the write response and checked against the write, and
  // the counts read must be exactly those of the responses before it.
  // A write during init waits for the counts to be zeroed, so its snapshot
  // cycle is not bounded.
  task automatic counter_snapshot(int unsigned vrf, bit clear, output vrf_counts_t seen,
                                  input bit select = 1'b1, input bit during_init = 1'b0,
                                  input bit outside_ones = 1'b0);
    logic [31:0] data[6];
    longint unsigned snapshot;
    longint unsigned accepted;
    vrf_counts_t want;
    if (select) reg_write(REG_CTR_VRF, (outside_ones ? 32'hFFFF_F000 : 32'h0) | vrf);
    reg_write(REG_CTR_CTRL, (outside_ones ? 32'hFFFF_FFFC : 32'h0) | (clear ? CTR_CLEAR :
                                                                       CTR_SNAPSHOT));
    @(negedge clk);
    #1;
    snapshot = bvalid_rise - SNAPSHOT_TO_BVALID;
    accepted = (aw_accept > w_accept) ? aw_accept : w_accept;
    last_snapshot_accept = accepted;

    // The counts at the snapshot, and after a clear only what came after it
    want = counts_before(vrf, snapshot);
    if (clear && vrf < VRFS) begin
      vrf_counts_t now = counts_of(vrf);
      counted[int'(vrf)] = '{hit: now.hit - want.hit, miss: now.miss - want.miss,
                             error: now.error - want.error};
    end
    if (vrf >= VRFS) want = '{hit: 0, miss: 0, error: 0};

    if (!during_init && (snapshot < accepted + SNAPSHOT_MIN || snapshot > accepted + SNAPSHOT_MAX))
    begin
      fail($sformatf(
           "counter snapshot at %0d, %0d cycles after the write was accepted, expected %0d to %0d",
           snapshot,
           snapshot - accepted,
           SNAPSHOT_MIN,
           SNAPSHOT_MAX
           ));
    end
    foreach (rsp_cycles[i]) begin
      if (rsp_cycles[i] == snapshot) fail($sformatf("lookup response in snapshot cycle %0d", snapshot));
    end

    reg_read(REG_CTR_HIT_LO, data[0]);
    reg_read(REG_CTR_HIT_HI, data[1]);
    reg_read(REG_CTR_MISS_HI, data[3]);
    reg_read(REG_CTR_MISS_LO, data[2]);
    reg_read(REG_CTR_ERROR_LO, data[4]);
    reg_read(REG_CTR_ERROR_HI, data[5]);
    seen = '{hit: {data[1][15:0], data[0]}, miss: {data[3][15:0], data[2]},
             error: {data[5][15:0], data[4]}};
    if (data[1][31:16] != 0 || data[3][31:16] != 0 || data[5][31:16] != 0) begin
      fail($sformatf("vrf %0d: counter high words 0x%h 0x%h 0x%h have bits above 15", vrf, data[1],
                     data[3], data[5]));
    end
    if (seen != want) begin
      fail($sformatf(
           "vrf %0d %s at cycle %0d: %s, expected %s",
           vrf,
           clear ? "clear" : "snapshot",
           snapshot,
           counts_str(
               seen
           ),
           counts_str(
               want
           )
           ));
    end else begin
      pass();
    end
  endtask

  // LOOKUP PATTERNS
  // The counter tests drive their own lookups: both lanes at full rate on
  // a VRF pattern, with keys that hit, fall to a default or miss.
  typedef enum int unsigned {
    PATTERN_OFF,
    PATTERN_ONE,  // every lookup on the first VRF
    PATTERN_ALTERNATE,  // the VRFs in turn on each lane, the lanes out of step
    PATTERN_SAME,  // the VRFs in turn, both lanes on the same VRF in a cycle
    PATTERN_RANDOM
  } pattern_e;

  pattern_e    pattern = PATTERN_OFF;
  int unsigned pattern_vrfs[$];
  int unsigned pattern_step[LANES] = '{0, 0};

  function automatic hem_req_t pattern_req(int unsigned lane);
    int unsigned vrf;
    logic family = 1'($urandom_range(3) == 0);
    addr_t keys[$];
    case (pattern)
      PATTERN_ONE: vrf = pattern_vrfs[0];
      PATTERN_ALTERNATE: vrf = pattern_vrfs[(pattern_step[lane] + lane) % pattern_vrfs.size()];
      PATTERN_SAME: vrf = pattern_vrfs[pattern_step[lane] % pattern_vrfs.size()];
      default: vrf = pattern_vrfs[$urandom_range(pattern_vrfs.size() - 1)];
    endcase
    pattern_step[lane]++;
    if ($urandom_range(1) == 0 && model.tables.exists(model.table_id(vrf, family))) begin
      hem_ref_table t = model.tables[model.table_id(vrf, family)];
      foreach (t.routes[key]) begin
        gen.route_keys(family, key[127:0], int'(key[LEN_W+127:128]), keys);
        break;
      end
    end
    if (keys.size() == 0) return gen.make_req(lane, vrf, family, gen.random_address(family));
    return gen.make_req(lane, vrf, family, keys[$urandom_range(keys.size() - 1)]);
  endfunction

  // The lanes accept together, so keeping both queues at the same depth
  // keeps PATTERN_SAME in step.
  always @(negedge clk) begin
    if (pattern != PATTERN_OFF && rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        while (lane_q[l].size() < 4) lane_q[l].push_back(pattern_req(l));
      end
    end
  end

  task automatic pattern_stop();
    pattern = PATTERN_OFF;
    wait_lookups();
    repeat (LATENCY + 2) @(posedge clk);
  endtask

  // Counter VRFs: IPv4 routes and no default (hits and misses), IPv4 and
  // IPv6 routes over defaults (hits and defaults), and an empty VRF.
  task automatic counter_tables(int unsigned vrfs[$]);
    foreach (vrfs[i]) begin
      int unsigned vrf = vrfs[i];
      if (i % 3 == 2) continue;
      ins(0, vrf, FAM_V4, ip4(10, vrf % 256, 0, 0), 16, 20'(vrf));
      ins(0, vrf, FAM_V4, ip4(192, 168, vrf % 256, 0), 24, 20'(vrf + 1000));
      if (i % 3 == 1) begin
        ins(0, vrf, FAM_V4, '0, 0, 20'(vrf + 2000));
        ins(0, vrf, FAM_V6, 128'h2001_0db8 << 96 | 128'(vrf) << 80, 48, 20'(vrf + 3000));
        ins(0, vrf, FAM_V6, '0, 0, 20'(vrf + 4000));
      end
    end
    wait_commands();
  endtask

  task automatic counters_exact(int unsigned vrfs[$]);
    vrf_counts_t seen;
    foreach (vrfs[i]) counter_snapshot(vrfs[i], 1'b0, seen);
  endtask

  // Design review R1: one VRF on both lanes back to back, then VRFs in
  // turn, with snapshots and clears taken while the lanes run at full rate.
  task automatic test_counters();
    int unsigned vrfs[$] = '{60, 61, 62, 63};
    vrf_counts_t seen;
    start_test();
    u_axil.delay_pct = 0;
    counter_tables(vrfs);
    counters_exact(vrfs);
    pattern_vrfs = vrfs;

    for (int p = PATTERN_ONE; p <= PATTERN_RANDOM; p++) begin
      pattern = pattern_e'(p);
      note($sformatf("counter pattern %s", pattern.name()));
      for (int n = 0; n < 24; n++) begin
        repeat ($urandom_range(120, 1)) @(posedge clk);
        counter_snapshot(vrfs[$urandom_range(vrfs.size() - 1)], n % 4 == 3, seen);
      end
      pattern_stop();
      counters_exact(vrfs);
    end

    // Snapshots of VRFs beyond the configured number read 0 and clear nothing
    pattern = PATTERN_ALTERNATE;
    counter_snapshot(VRFS, 1'b1, seen);
    counter_snapshot(4095, 1'b0, seen);
    pattern_stop();
    counters_exact(vrfs);
    if (counts_of(vrfs[0]).hit == 0 || counts_of(vrfs[0]).miss == 0) begin
      fail("counter traffic gave no hit or no miss");
    end
  endtask

  // Reset in the middle of counted traffic, a snapshot in the first cycle
  // after reset, snapshots through init, and snapshots without a gap across
  // the end of init while requests wait to be accepted in the first ready
  // cycle.
  task automatic test_counters_init();
    int unsigned vrfs[$] = '{0, 5, 200};
    vrf_counts_t seen;
    longint unsigned start;
    longint unsigned issue;
    longint unsigned lead;
    longint unsigned init_span;
    start_test();
    init_span = first_ready_cycle - release_cycle;
    u_axil.delay_pct = 0;
    counter_tables(vrfs);
    pattern_vrfs = vrfs;
    pattern = PATTERN_RANDOM;
    repeat (300) @(posedge clk);
    counter_snapshot(5, 1'b0, seen);
    if (seen.hit + seen.miss == 0) fail("no lookups counted before the reset");

    apply_reset();
    pattern = PATTERN_RANDOM;
    counter_snapshot(0, 1'b0, seen, 1'b0, 1'b1);
    start = cyc;
    while (cyc < release_cycle + init_span - 2500) begin
      counter_snapshot(vrfs[$urandom_range(vrfs.size() - 1)], 1'b0, seen, 1'b1, 1'b1);
      repeat (2000) @(posedge clk);
      kick();
    end

    // One snapshot write timed to be accepted in the first ready cycle, with
    // the write channel's lead measured just before.
    u_axil.split_aw_w = 1'b0;
    reg_write(REG_CTR_VRF, 5);
    issue = cyc;
    counter_snapshot(5, 1'b0, seen, 1'b0, 1'b1);
    lead = last_snapshot_accept - issue;
    while (cyc + lead < release_cycle + init_span) @(posedge clk);
    counter_snapshot(5, 1'b0, seen, 1'b0, !init_seen);
    if (last_snapshot_accept != first_ready_cycle) begin
      fail($sformatf(
           "snapshot write accepted at %0d, first ready cycle %0d", last_snapshot_accept,
           first_ready_cycle));
    end
    u_axil.split_aw_w = 1'b1;

    while (!init_seen || cyc < first_ready_cycle + 200) begin
      counter_snapshot(5, 1'b0, seen, 1'b0, !init_seen);
      kick();
      if (cyc - start > 2 * INIT_CYCLES) finish_fail("lanes never became ready after init");
    end
    if (first_accept_cycle != first_ready_cycle) begin
      fail($sformatf(
           "first request accepted at %0d, lanes ready at %0d", first_accept_cycle, first_ready_cycle
           ));
    end
    pattern_stop();
    counters_exact(vrfs);
  endtask

  // Error counts from a double flip in one lane's root word of a VRF.
  task automatic test_counters_error();
    int unsigned vrfs[$] = '{40, 41};
    vrf_counts_t seen;
    bit planted;
    start_test();
    u_axil.delay_pct = 0;
    plant_error(TARGET_ROOT, 0, FAM_V4, 40, 2, planted);
    insert_route(0, first_route(41, FAM_V4));
    wait_commands();
    error_expected[0][model.table_id(40, FAM_V4)] = ERR_ONLY;
    pattern_vrfs = vrfs;
    for (int p = PATTERN_ONE; p <= PATTERN_SAME; p++) begin
      pattern = pattern_e'(p);
      for (int n = 0; n < 12; n++) begin
        repeat ($urandom_range(120, 1)) @(posedge clk);
        counter_snapshot(vrfs[$urandom_range(1)], n % 4 == 3, seen);
      end
      pattern_stop();
      counters_exact(vrfs);
    end
    if (counts_of(40).error == 0) fail("no error counted");
    errors_clear();
  endtask

  // SCRUBBING
  localparam int unsigned REG_SCRUB_CORRECTED = 'h084;
  localparam int unsigned REG_SCRUB_UNCORRECTABLE = 'h088;
  localparam int unsigned REG_SCRUB_LOST = 'h08C;
  localparam int unsigned REG_SCRUB_DROPPED = 'h090;
  localparam int unsigned REG_SCRUB_PASSES = 'h094;
  localparam int unsigned REG_SCRUB_LOG = 'h09C;
  localparam logic [31:0] IRQ_SCRUB = 32'h20;
  localparam logic [31:0] SCRUB_ENABLE = 32'h1;
  localparam longint unsigned SCRUB_MARGIN = 50000;  // write-backs, polling and register reads

  // A word planted behind the walk is found only after the walk wraps, so
  // the wait covers a whole pass with the engine idle: a frame per word and
  // two per change of memory.
  function automatic longint unsigned scrub_pass_cycles();
    longint unsigned frames = 4 * CFG.vrfs + 2 * 2;
    for (int f = 0; f < 2; f++) begin
      for (int unsigned s = 0; s < CFG.stages; s++) begin
        if (has_memory(CFG, 1'(f), s)) frames += depth(CFG, 1'(f), s) + 2;
      end
    end
    return frames * CFG.frame_len;
  endfunction

  typedef struct packed {
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    logic [31:0] lost;
    logic [31:0] dropped;
  } scrub_counts_t;

  task automatic scrub_counts(output scrub_counts_t counts);
    logic [31:0] data;
    reg_read(REG_SCRUB_CORRECTED, data);
    counts.corrected = data;
    reg_read(REG_SCRUB_UNCORRECTABLE, data);
    counts.uncorrectable = data;
    reg_read(REG_SCRUB_LOST, data);
    counts.lost = data;
    reg_read(REG_SCRUB_DROPPED, data);
    counts.dropped = data;
  endtask

  // Polls the counts until they change or the scrubber has had time for
  // a whole pass. The four counts are read one after another, so a change
  // is read again until two reads agree, which keeps a word's counts whole.
  task automatic scrub_wait(scrub_counts_t start_counts, output scrub_counts_t after);
    longint unsigned start = cyc;
    scrub_counts_t again;
    forever begin
      repeat (500) @(posedge clk);
      kick();
      scrub_counts(after);
      if (after != start_counts) begin
        do begin
          again = after;
          scrub_counts(after);
        end while (after != again);
        return;
      end
      if (cyc - start > scrub_pass_cycles() + SCRUB_MARGIN) begin
        fail($sformatf("scrubber found nothing in %0d cycles", scrub_pass_cycles() + SCRUB_MARGIN));
        return;
      end
    end
  endtask

  // A two-level IPv4 tree whose root sits at stage 6, early in the walk,
  // with flips planted in the root when a leaf split rewrites it.
  task automatic scrub_plant(int unsigned vrf, int unsigned lane, int unsigned flips,
                             output int unsigned ptr);
    bit done;
    hem_root_t root = root_of(0, vrf, FAM_V4);
    int unsigned grown = 0;
    ptr = 0;
    while (!root.valid || root.stage == CFG.stages - 1) begin
      insert_route(0, grow_route(vrf, FAM_V4));
      wait_commands();
      root = root_of(0, vrf, FAM_V4);
      if (++grown > 100) begin
        fail($sformatf("vrf %0d never split", vrf));
        return;
      end
    end
    inject_hits = 0;
    inject_arm(TARGET_NODE, lane, int'(root.stage), int'(FAM_V4), 1'b0, int'(root.ptr), flips);
    grow_until(vrf, FAM_V4, 100, done);
    settle_waves();
    inject.armed = 1'b0;
    if (!done) fail($sformatf("vrf %0d: root never rewritten", vrf));
    ptr = int'(root.ptr);
  endtask

  // One flip in one copy, two flips in one copy, two flips in both copies
  task automatic scrub_case(int unsigned vrf, int unsigned lane, int unsigned flips,
                            scrub_counts_t expected_step);
    scrub_counts_t previous;
    scrub_counts_t after;
    int unsigned ptr;
    logic [31:0] data;
    logic [31:0] log_want;

    reg_write(REG_SCRUB_CTRL, 32'h0);
    scrub_plant(vrf, lane, flips, ptr);
    scrub_counts(previous);
    if (flips == 2) begin
      if (lane == BOTH_LANES) begin
        error_node[0] = '{valid: 1'b1, vrf: vrf, family: FAM_V4, stage: CFG.stages - 2, ptr: ptr};
        error_node[1] = error_node[0];
      end else begin
        error_expected[lane][model.table_id(vrf, FAM_V4)] = ERR_OR_MODEL;
      end
    end
    gen.traffic_vrfs = '{vrf};
    traffic_on = 1'b1;
    reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE);
    scrub_wait(previous, after);
    traffic_on = 1'b0;
    wait_lookups();
    repeat (LATENCY + 2) @(posedge clk);
    if (after != previous + expected_step) begin
      fail($sformatf(
           "scrub of %0d flips in lane %0d: corrected %0d uncorrectable %0d lost %0d dropped %0d, up from %0d %0d %0d %0d",
           flips,
           lane,
           after.corrected,
           after.uncorrectable,
           after.lost,
           after.dropped,
           previous.corrected,
           previous.uncorrectable,
           previous.lost,
           previous.dropped
           ));
    end else begin
      pass();
    end

    // A repaired word reads clean on both lanes, a lost one stays in error
    if (lane != BOTH_LANES) errors_clear();
    sweep('{vrf}, 8);
    if (lane == BOTH_LANES) begin
      log_want = {1'b1, 1'b0, 4'd0, 2'd0, 1'(FAM_V4), 3'(CFG.stages - 2), 3'd0, 17'(ptr)};
      reg_read(REG_SCRUB_LOG, data);
      if (data != log_want) fail($sformatf("SCRUB_LOG 0x%08h, expected 0x%08h", data, log_want));
      reg_read(REG_IRQ_STATUS, data);
      if (!data[5]) fail($sformatf("IRQ_STATUS 0x%08h without SCRUB", data));
      errors_clear();
    end
  endtask

  // Polls the counts until they reach the expected step, or pass it, or the
  // scrubber has had time for a whole pass.
  task automatic scrub_wait_step(scrub_counts_t start_counts, scrub_counts_t step,
                                 output scrub_counts_t after);
    longint unsigned start = cyc;
    scrub_counts_t   target = start_counts + step;
    forever begin
      repeat (500) @(posedge clk);
      kick();
      scrub_counts(after);
      if (after.corrected >= target.corrected && after.uncorrectable >= target.uncorrectable &&
          after.lost >= target.lost && after.dropped >= target.dropped) begin
        return;
      end
      if (after.corrected > target.corrected || after.uncorrectable > target.uncorrectable ||
          after.lost > target.lost || after.dropped > target.dropped) begin
        return;
      end
      if (cyc - start > scrub_pass_cycles() + SCRUB_MARGIN) return;
    end
  endtask

  // ROOT AND DEFAULT TABLE REPAIRS
  // The tables come last in the walk, so this case waits from wherever the
  // scrubber stands to the end of the pass. The root entry
  // of one VRF holds two flips in lane 0's copy and is rebuilt from copy 1,
  // and the default entry of another holds one flip in lane 1's copy.
  task automatic scrub_table_case(int unsigned root_vrf, int unsigned default_vrf);
    scrub_counts_t   step = '{corrected: 1, uncorrectable: 1, lost: 0, dropped: 0};
    scrub_counts_t   previous;
    scrub_counts_t   after;
    longint unsigned lane0_errors;
    logic    [31:0] corrected;
    logic    [31:0] uncorrectable;
    bit              planted;

    reg_write(REG_SCRUB_CTRL, 32'h0);
    plant_error(TARGET_ROOT, 0, FAM_V4, root_vrf, 2, planted);
    if (!planted) return;
    plant_error(TARGET_DEFAULT, 1, FAM_V6, default_vrf, 1, planted);
    if (!planted) return;
    error_expected[0][model.table_id(root_vrf, FAM_V4)] = ERR_ONLY;

    // Only lane 0's lookups of the root VRF read the bad copy
    ecc_clear();
    lane0_errors = error_responses[0];
    quiet_sweep('{root_vrf, default_vrf}, 8);
    reg_read(REG_ECC_CORRECTED, corrected);
    reg_read(REG_ECC_UNCORRECTABLE, uncorrectable);
    if (corrected == 0 || uncorrectable == 0) begin
      fail($sformatf("table flips before the scrub: ECC_CORRECTED %0d ECC_UNCORRECTABLE %0d",
                     corrected, uncorrectable));
    end else begin
      pass();
    end
    if (error_responses[0] == lane0_errors) fail("no lane 0 lookup met the bad root entry");
    else pass();

    // Lookups stay off for the wait, which is most of a pass, to keep the
    // run short. The sweeps on either side check both lanes.
    scrub_counts(previous);
    reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE);
    scrub_wait_step(previous, step, after);
    if (after != previous + step) begin
      fail($sformatf(
           "scrub of the tables: corrected %0d uncorrectable %0d lost %0d dropped %0d, up from %0d %0d %0d %0d",
           after.corrected,
           after.uncorrectable,
           after.lost,
           after.dropped,
           previous.corrected,
           previous.uncorrectable,
           previous.lost,
           previous.dropped
           ));
    end else begin
      pass();
    end

    // Both entries read clean in both copies after the repair
    errors_clear();
    ecc_clear();
    quiet_sweep('{root_vrf, default_vrf}, 8);
    reg_read(REG_ECC_CORRECTED, corrected);
    reg_read(REG_ECC_UNCORRECTABLE, uncorrectable);
    if (corrected != 0 || uncorrectable != 0) begin
      fail($sformatf("tables after the scrub: ECC_CORRECTED %0d ECC_UNCORRECTABLE %0d",
                     corrected, uncorrectable));
    end else begin
      pass();
    end
  endtask

  // The scrubber starts at the first word of a pass, so the tables are
  // reached about 430,000 cycles after it is enabled.
  task automatic test_scrub_tables();
    start_test();
    reg_write(REG_SCRUB_PERIOD, 1);
    scrub_table_case(183, 184);
  endtask

  task automatic test_scrub();
    start_test();
    reg_write(REG_SCRUB_PERIOD, 1);
    scrub_case(180, 0, 1, '{corrected: 1, uncorrectable: 0, lost: 0, dropped: 0});
    scrub_case(181, 1, 2, '{corrected: 0, uncorrectable: 1, lost: 0, dropped: 0});
    scrub_case(182, BOTH_LANES, 2, '{corrected: 0, uncorrectable: 2, lost: 1, dropped: 0});
  endtask

  // PARTITION ACCOUNTS
  localparam int unsigned REG_ACCOUNT_SELECT = 'h040;
  localparam int unsigned REG_ACCOUNT_RESERVATION = 'h044;
  localparam int unsigned REG_ACCOUNT_CAP = 'h048;
  localparam int unsigned REG_ACCOUNT_USED = 'h04C;
  localparam int unsigned REG_FREE_WORDS = 'h050;
  localparam int unsigned REG_DEFERRED_WORDS = 'h054;
  localparam int unsigned REG_ACCOUNT_STATUS = 'h058;
  localparam logic [31:0] IRQ_RESV_REFUSED = 32'h10;
  localparam int unsigned LEAF4 = 8 + 7;  // class of the IPv4 leaves
  localparam int unsigned STAGE6_4 = 8 + 6;  // class of the IPv4 nodes above the leaves
  localparam int unsigned MAINTENANCE_RESERVE = 2;

  task automatic acct_select(int unsigned partition, int unsigned class_id);
    reg_write(REG_ACCOUNT_SELECT, {19'd0, 5'(class_id), 4'd0, 4'(partition)});
  endtask

  task automatic acct_read(int unsigned partition, int unsigned class_id, int unsigned offset,
                           output int unsigned value);
    logic [31:0] data;
    acct_select(partition, class_id);
    reg_read(offset, data);
    value = int'(data);
  endtask

  // Writes a reservation or cap and checks the refusal flag and interrupt
  task automatic acct_write(int unsigned partition, int unsigned class_id, int unsigned offset,
                            int unsigned value, bit expect_refused);
    logic [31:0] data;
    int unsigned previous;
    acct_read(partition, class_id, offset, previous);
    reg_write(REG_IRQ_STATUS, IRQ_RESV_REFUSED);
    reg_write(offset, value);
    reg_read(REG_ACCOUNT_STATUS, data);
    if (data[0] != expect_refused) begin
      fail($sformatf("partition %0d class %0d: write of %0d to 0x%03h %s, ACCT_STATUS 0x%h",
                     partition, class_id, value, offset, expect_refused ? "taken" : "refused",
                     data));
    end else begin
      pass();
    end
    reg_read(offset, data);
    if (int'(data) != (expect_refused ? previous : value)) begin
      fail($sformatf("partition %0d class %0d: 0x%03h reads %0d after writing %0d", partition,
                     class_id, offset, data, value));
    end
    if (offset == REG_ACCOUNT_RESERVATION) begin
      reg_read(REG_IRQ_STATUS, data);
      if (data[4] != expect_refused) begin
        fail($sformatf("IRQ_STATUS.RESV_REFUSED %0d after a reservation write %s", data[4],
                       expect_refused ? "expected refused" : "expected taken"));
      end
    end
  endtask

  task automatic expect_used(int unsigned partition, int unsigned class_id, int unsigned used,
                             string when);
    int unsigned seen;
    acct_read(partition, class_id, REG_ACCOUNT_USED, seen);
    if (seen != used) begin
      fail($sformatf("%s: partition %0d class %0d ACCT_USED %0d, expected %0d", when, partition,
                     class_id, seen, used));
    end else begin
      pass();
    end
  endtask

  // Waits for deferred free of a class to drain back to its free list
  task automatic drain_deferred(int unsigned class_id);
    int unsigned deferred = 1;
    longint unsigned start = cyc;
    while (deferred != 0) begin
      acct_read(0, class_id, REG_DEFERRED_WORDS, deferred);
      if (cyc - start > 2000) begin
        fail($sformatf("class %0d: %0d words still in deferred free", class_id, deferred));
        return;
      end
    end
  endtask

  function automatic hem_cmd_t new_vrf_insert(int unsigned vrf);
    return gen.make_cmd(OP_INSERT, FAM_V4, vrf, ip4(10, vrf % 256, 0, 0), 16, 20'(vrf));
  endfunction

  // Partition 1 at its cap of IPv4 leaves is refused with nothing written
  // while partition 2 keeps allocating, and gets its words back on deletes.
  task automatic test_acct_cap();
    hem_cmd_t cmd;
    int unsigned cap = 3;
    start_test();
    for (int v = 0; v < 8; v++) map_vrf(10 + v, 1, 1'b1);
    for (int v = 0; v < 12; v++) map_vrf(30 + v, 2, 1'b1);
    expect_used(1, LEAF4, 0, "after init");
    acct_write(1, LEAF4, REG_ACCOUNT_CAP, cap, 1'b0);

    // Each new VRF takes one leaf word. Partition 2 runs alongside.
    for (int v = 0; v < 6; v++) begin
      cmd = new_vrf_insert(10 + v);
      if (v >= cap) expect_status(cmd, ST_CAP_EXCEEDED);
      submit(1, cmd);
    end
    for (int v = 0; v < 12; v++) submit(2, new_vrf_insert(30 + v));
    wait_commands();
    expect_used(1, LEAF4, cap, "partition 1 at its cap");
    expect_used(2, LEAF4, 12, "partition 2 alongside");
    sweep('{10, 11, 12, 13, 14, 15});

    // A route into a leaf with room needs no word
    ins(1, 10, FAM_V4, ip4(10, 10, 7, 0), 24, 20'h10007);
    wait_commands();
    expect_used(1, LEAF4, cap, "insert into a leaf with room");

    // Emptying a VRF gives its leaf back once deferred free drains
    del(1, 11, FAM_V4, ip4(10, 11, 0, 0), 16);
    wait_commands();
    drain_deferred(LEAF4);
    expect_used(1, LEAF4, cap - 1, "after a VRF was emptied");
    submit(1, new_vrf_insert(13));
    cmd = new_vrf_insert(14);
    expect_status(cmd, ST_CAP_EXCEEDED);
    submit(1, cmd);
    wait_commands();
    sweep('{10, 11, 12, 13, 14});
    expect_used(1, LEAF4, cap, "at the cap again");
  endtask

  // A split needs a word in the class above the leaves and one more leaf.
  // With either cap reached the insert that would split is refused whole,
  // and it succeeds once the cap is raised.
  task automatic split_at_cap(int unsigned vrf, int unsigned class_id);
    hem_ref_table table_now;
    hem_cmd_t cmd;
    int unsigned used;
    int unsigned n = 0;
    route_t route;

    map_vrf(vrf, 1, 1'b1);
    table_now = model.get_table(vrf, FAM_V4);
    forever begin
      route = r4(vrf, ip4(10, vrf % 256, n, 0), 24, 20'(n + 1));
      if (table_now.tree_entries(1'b1, table_now.key_of(to_addr(FAM_V4, route.prefix), route.len))
          > CFG.fanout4 - 1) break;
      insert_route(1, route);
      wait_commands();
      n++;
    end
    acct_read(1, class_id, REG_ACCOUNT_USED, used);
    acct_write(1, class_id, REG_ACCOUNT_CAP, used, 1'b0);
    cmd = gen.make_cmd(OP_INSERT, FAM_V4, vrf, route.prefix, route.len, route.next_hop);
    expect_status(cmd, ST_CAP_EXCEEDED);
    submit(1, cmd);
    wait_commands();
    expect_used(1, class_id, used, "split refused at the cap");
    sweep('{vrf});
    acct_write(1, class_id, REG_ACCOUNT_CAP, used + 4, 1'b0);
    insert_route(1, route);
    wait_commands();
    sweep('{vrf});
    if (root_of(0, vrf, FAM_V4).stage == CFG.stages - 1) begin
      fail($sformatf("vrf %0d: the insert past one leaf did not split", vrf));
    end
  endtask

  task automatic test_acct_split();
    start_test();
    split_at_cap(90, STAGE6_4);
    split_at_cap(91, LEAF4);
  endtask

  // Reservation writes at the edge of the words not in use, and a
  // reservation allocated in full while another partition floods the pool.
  task automatic test_acct_reservation();
    int unsigned free_words;
    int unsigned pool;
    int unsigned flood_ok = 0;
    int unsigned reserved = 16;
    hem_cmd_t cmd;
    start_test();
    for (int v = 0; v < reserved; v++) map_vrf(100 + v, 1, 1'b1);
    for (int v = 0; v < 40; v++) map_vrf(150 + v, 2, 1'b1);
    acct_read(0, LEAF4, REG_FREE_WORDS, free_words);
    if (free_words != depth(CFG, FAM_V4, CFG.stages - 1)) begin
      fail($sformatf("CLASS_FREE of the IPv4 leaves %0d after init, expected %0d", free_words,
                     depth(CFG, FAM_V4, CFG.stages - 1)));
    end

    // The sum of unused reservations and the reserve may reach the free words
    acct_write(3, LEAF4, REG_ACCOUNT_RESERVATION, free_words, 1'b1);
    acct_write(1, LEAF4, REG_ACCOUNT_RESERVATION, reserved, 1'b0);
    acct_write(3, LEAF4, REG_ACCOUNT_RESERVATION,
               free_words - MAINTENANCE_RESERVE - reserved + 1, 1'b1);
    pool = 24;
    acct_write(3, LEAF4, REG_ACCOUNT_RESERVATION,
               free_words - MAINTENANCE_RESERVE - reserved - pool, 1'b0);

    // Partition 2 floods the pool of 24 unreserved words at ten times the
    // weight of partition 1, which allocates its whole reservation
    reg_write(REG_MAX_WEIGHT, 10);
    reg_write(preg(2, P_WEIGHT), 10);
    for (int v = 0; v < 40; v++) begin
      cmd = new_vrf_insert(150 + v);
      if (v >= pool) expect_status(cmd, ST_NO_SPACE);
      submit(2, cmd);
    end
    for (int v = 0; v < reserved; v++) submit(1, new_vrf_insert(100 + v));
    wait_commands();
    expect_used(1, LEAF4, reserved, "reservation allocated under flood");
    expect_used(2, LEAF4, pool, "flood took the pool");
    acct_write(1, LEAF4, REG_ACCOUNT_RESERVATION, reserved + 1, 1'b1);
    sweep('{100, 101, 150, 151, 189});
  endtask

  /* verilator lint_on WIDTHTRUNC */
