// Behavioural tables and port models around the tree engine, with table checks.
// The models compare packed fields with int counters and indices, so zero
// extension and sign changes are intended, and records are passed whole
// where only some fields are read.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
// verilog_format: off
`pragma diagnostic ignore="-Wwidth-expand"
`pragma diagnostic ignore="-Wsign-conversion"
// verilog_format: on
package tb_tree_engine_env_pkg;
  import hem_pkg::*;
  import tb_tree_engine_ref_pkg::*;

  typedef class env_impl;

  localparam int unsigned SLOT_W = $clog2(CFG.frame_len);
  localparam int unsigned NODE_SPACE = 1 << PTR_W;
  localparam int unsigned FREE_DELAY = lookup_latency(CFG) + CFG.frame_len;
  localparam int unsigned TREE_RESERVE = 2;
  localparam int unsigned WAVE_END = off_stage(CFG.stages);

  localparam byte WORD_TREE = 8'd1;
  localparam byte WORD_DEFERRED = 8'd2;

  // CHECK ACCOUNTING
  int unsigned checks_passed;
  int unsigned checks_failed;
  string case_label = "setup";
  longint cycle;

  // A run stops at its tenth failure, because a faulty design can fill the
  // model memories with unknown words that slow the simulator to a halt.
  localparam int unsigned FAIL_LIMIT = 10;

  function automatic void fail(string text);
    checks_failed++;
    $display("ERROR @%0d [%s] %s", cycle, case_label, text);
    if (checks_failed >= FAIL_LIMIT) begin
      $display("%0d passed, %0d failed", checks_passed, checks_failed);
      $fatal(1, "tree engine testbench: too many failures");
    end
  endfunction

  function automatic void pass();
    checks_passed++;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return limit <= 1 ? 0 : $urandom_range(limit - 1, 0);
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [KEY_W-1:0] random128();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // BEHAVIOURAL MEMORIES
  // Words never written read as the empty node that init leaves behind. The
  // lane copy takes each operation as its bubble passes the memory. The view
  // takes every write of a wave at once when the wave is taken, so it is the
  // table that a lookup accepted after that bubble sees, and the checks read it.
  hem_node_t node_mem[int];
  hem_root_t root_mem[int];
  hem_default_t default_mem[int];
  hem_ovf_entry_t ovf_mem[int];
  hem_node_t lane_node_mem[int];
  hem_root_t lane_root_mem[int];
  hem_default_t lane_default_mem[int];
  hem_ovf_entry_t lane_ovf_mem[int];

  function automatic int node_index(logic family, int unsigned stage, int unsigned ptr);
    return int'((32'(family) * MAX_STAGES + stage) * NODE_SPACE + ptr);
  endfunction

  function automatic int table_index(logic family, int unsigned vrf);
    return int'((32'(family) << VRF_W) | vrf);
  endfunction

  function automatic hem_node_t node_read(logic family, int unsigned stage, int unsigned ptr);
    int index;
    index = node_index(family, stage, ptr);
    return node_mem.exists(index) ? node_mem[index] : '0;
  endfunction

  function automatic void node_write(logic family, int unsigned stage, int unsigned ptr,
                                     hem_node_t node);
    node_mem[node_index(family, stage, ptr)] = node;
    lane_node_mem[node_index(family, stage, ptr)] = node;
  endfunction

  function automatic void root_write(logic family, int unsigned vrf, hem_root_t root);
    root_mem[table_index(family, vrf)] = root;
    lane_root_mem[table_index(family, vrf)] = root;
  endfunction

  function automatic hem_node_t lane_node_read(logic family, int unsigned stage, int unsigned ptr);
    int index;
    index = node_index(family, stage, ptr);
    return lane_node_mem.exists(index) ? lane_node_mem[index] : '0;
  endfunction

  function automatic hem_root_t lane_root_read(logic family, int unsigned vrf);
    int index;
    if (vrf >= CFG.vrfs) return '0;
    index = table_index(family, vrf);
    return lane_root_mem.exists(index) ? lane_root_mem[index] : '0;
  endfunction

  function automatic hem_default_t lane_default_read(logic family, int unsigned vrf);
    int index;
    if (vrf >= CFG.vrfs) return '0;
    index = table_index(family, vrf);
    return lane_default_mem.exists(index) ? lane_default_mem[index] : '0;
  endfunction

  // UNCORRECTABLE COPIES
  // A marked word reads uncorrectable on its own lane's taps, and a probe on
  // that lane stops there with its error set, until a write repairs both
  // copies.
  bit ecc_bad_node[2][int];
  bit ecc_bad_root[2][int];
  bit ecc_bad_default[2][int];

  function automatic void ecc_clear();
    for (int copy = 0; copy < 2; copy++) begin
      ecc_bad_node[copy].delete();
      ecc_bad_root[copy].delete();
      ecc_bad_default[copy].delete();
    end
  endfunction

  function automatic hem_ecc_e ecc_of(bit bad);
    return bad ? ECC_UNCORRECTABLE : ECC_CLEAN;
  endfunction

  function automatic hem_root_t root_read(logic family, int unsigned vrf);
    int index;
    if (vrf >= CFG.vrfs) return '0;
    index = table_index(family, vrf);
    return root_mem.exists(index) ? root_mem[index] : '0;
  endfunction

  function automatic hem_default_t default_read(logic family, int unsigned vrf);
    int index;
    if (vrf >= CFG.vrfs) return '0;
    index = table_index(family, vrf);
    return default_mem.exists(index) ? default_mem[index] : '0;
  endfunction

  function automatic hem_ovf_entry_t ovf_read(int unsigned index);
    return ovf_mem.exists(index) ? ovf_mem[index] : '0;
  endfunction

  // NODE CLASSES
  function automatic logic class_family(int unsigned class_id);
    return class_id < MAX_STAGES ? FAM_V6 : FAM_V4;
  endfunction

  function automatic int unsigned class_stage(int unsigned class_id);
    return class_id % MAX_STAGES;
  endfunction

  function automatic int unsigned class_depth(int unsigned class_id);
    if (class_id == CLASS_OVF) return CFG.ovf_entries;
    if (class_id >= NUM_CLASSES) return 0;
    if (!has_memory(CFG, class_family(class_id), class_stage(class_id))) return 0;
    return depth(CFG, class_family(class_id), class_stage(class_id));
  endfunction

  function automatic int word_id(int unsigned class_id, int unsigned ptr);
    return int'(class_id * NODE_SPACE + ptr);
  endfunction

  // ROUTES AND THE COMMAND IN PROGRESS
  route_t routes[$];  // reference of every table
  route_t routes_old[$];  // before the command in progress
  route_t routes_new[$];  // after it, when it succeeds
  logic [KEY_W-1:0] probe_keys[$];  // keys checked after every write wave

  bit cmd_active;
  hem_cmd_t cmd;
  int unsigned cmd_part;
  kind_e cmd_kind;
  longint cmd_grant_cycle;
  int cmd_waves;
  int cmd_write_waves;
  int cmd_write_ops;
  bit cmd_cpl_posted;
  int cmd_adm_count;
  bit cmd_adm_refused;
  hem_status_e cmd_adm_status;
  int cmd_pops;
  int cmd_frees;
  int cmd_delta;
  int cmd_delta_count;
  int cmd_class_pops[NUM_CLASSES];
  int cmd_class_frees[NUM_CLASSES];
  hem_adm_req_t cmd_adm_req;
  int cmd_adm_waits;
  int cmd_serial;  // numbers the commands, so a wave knows its own
  int cmd_idle_slots;  // slots the engine could have taken since its last probe
  int cmd_read_slots;  // of those, the slots before its first read wave, or -1

  function automatic void cmd_clear();
    cmd_serial++;
    cmd_adm_req = '0;
    cmd_adm_waits = 0;
    cmd_idle_slots = 0;
    cmd_read_slots = -1;
    for (int unsigned class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      cmd_class_pops[class_id]  = 0;
      cmd_class_frees[class_id] = 0;
    end
    cmd_waves = 0;
    cmd_write_waves = 0;
    cmd_write_ops = 0;
    cmd_cpl_posted = 0;
    cmd_adm_count = 0;
    cmd_adm_refused = 0;
    cmd_adm_status = ST_SUCCESS;
    cmd_pops = 0;
    cmd_frees = 0;
    cmd_delta = 0;
    cmd_delta_count = 0;
  endfunction

  // VRF MAP MODEL STATE
  int vrf_part[int];
  int route_count[int];
  bit map_pending;
  int unsigned map_wait;
  logic [VRF_W-1:0] map_vrf;
  hem_map_rsp_t drv_part_answer;

  function automatic int unsigned partition_of(int unsigned vrf);
    return vrf_part.exists(vrf) ? vrf_part[vrf] : vrf % CFG.partitions;
  endfunction

  function automatic int count_of(int unsigned vrf);
    return route_count.exists(vrf) ? route_count[vrf] : 0;
  endfunction

  // ALLOCATOR MODEL STATE
  localparam int NO_CAP = 1 << 30;

  int free_list[NUM_CLASSES][$];
  byte word_state[int];
  int word_vrf[int];
  int word_part[int];
  int deferred_word[$];
  longint deferred_release[$];
  int deferred_count[NUM_CLASSES];
  int part_used[MAX_PARTITIONS][NUM_CLASSES];
  int part_cap[MAX_PARTITIONS][NUM_CLASSES];
  int unsigned free_ready_pct;
  logic drv_free_ready;
  bit free_waiting;
  hem_free_t free_held;
  int adm_wait_count;  // admissions answered late for words in deferred free
  bit adm_active;
  int promised[NUM_CLASSES];
  bit adm_pending;
  int unsigned adm_wait;
  hem_adm_req_t adm_request;
  int unsigned pop_word_ptr[$];  // pops in flight, oldest first
  int unsigned pop_wait[$];
  int unsigned adm_refuse_pct;
  logic drv_adm_done;
  hem_adm_rsp_t drv_adm_rsp;
  logic drv_pop_done;
  logic [PTR_W-1:0] drv_pop_ptr;

  function automatic void alloc_init();
    for (int unsigned class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      free_list[class_id].delete();
      for (int unsigned ptr = 0; ptr < class_depth(class_id); ptr++) begin
        free_list[class_id].push_back(int'(ptr));
      end
      promised[class_id] = 0;
      deferred_count[class_id] = 0;
      for (int part = 0; part < MAX_PARTITIONS; part++) begin
        part_used[part][class_id] = 0;
        part_cap[part][class_id]  = NO_CAP;
      end
    end
  endfunction

  // A cap at the current use lets the partition grow by no word at all.
  function automatic void cap_partition(int unsigned part, bit capped);
    for (int unsigned class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      part_cap[part][class_id] = capped ? part_used[part][class_id] : NO_CAP;
    end
  endfunction

  function automatic int unsigned class_reserve(int unsigned class_id);
    return class_id == CLASS_OVF ? 0 : TREE_RESERVE;
  endfunction

  // Mostly the word freed last, as from a trail, so that released words are
  // soon reused; otherwise a random one, so that pointers vary.
  function automatic int take_word(int unsigned class_id, int unsigned vrf, int unsigned part);
    return env_impl::take_word(class_id, vrf, part);
  endfunction

  // Holds back every free word of a class but the maintenance reserve.
  int parked_class;
  int parked[$];

  function automatic void park_words(int unsigned class_id);
    parked_class = int'(class_id);
    while (free_list[class_id].size() > TREE_RESERVE)
    parked.push_back(free_list[class_id].pop_back());
  endfunction

  function automatic void unpark_words();
    while (parked.size() > 0) free_list[parked_class].push_back(parked.pop_back());
  endfunction

  function automatic bit word_owned(int unsigned class_id, int unsigned ptr, int unsigned vrf);
    int word;
    word = word_id(class_id, ptr);
    return word_state.exists(word) && word_state[word] == WORD_TREE && word_vrf[word] == vrf;
  endfunction

  // SEQUENCER AND LANE MODEL STATE
  logic drv_wave_ready;
  logic [WAVE_ID_W-1:0] drv_wave_id;
  logic drv_wave_done;
  logic [WAVE_ID_W-1:0] drv_wave_done_id;
  hem_tap_root_t [1:0] drv_tap_root;
  hem_tap_default_t [1:0] drv_tap_default;
  hem_tap_node_t [1:0][1:0][MAX_STAGES-1:0] drv_tap_node;
  hem_probe_rsp_t [1:0] drv_probe_rsp;
  hem_ovf_probe_rsp_t drv_ovf_probe_rsp;
  int unsigned scrub_pct;  // frames kept by the scrubber
  int unsigned scrub_idle_pct;  // slot-0 bubbles the engine leaves that the scrubber takes

  // One bubble in the pipeline, with the wave it carries
  typedef struct {
    hem_wave_t wave;
    longint start;
    logic [WAVE_ID_W-1:0] id;
    bit scrub;
    bit writes;
    bit dropped;
    int serial;
    int cmd_serial;
    logic [1:0] live;
    logic [1:0] error;  // lane stopped at an uncorrectable word
    hem_root_t [1:0] root;
    logic [1:0][PTR_W-1:0] ptr;
    logic [1:0] cand_valid;
    hem_value_t [1:0] cand;
    hem_ovf_probe_rsp_t ovf_result;
    logic scrub_family;
    int scrub_stage;
    int scrub_ptr;
    int scrub_vrf;
  } flight_t;

  flight_t flights[$];

  function automatic flight_t flight_new();
    flight_t flight;
    flight.wave = '0;
    flight.start = cycle;
    flight.id = '0;
    flight.scrub = 1'b0;
    flight.writes = 1'b0;
    flight.dropped = 1'b0;
    flight.serial = 0;
    flight.cmd_serial = 0;
    flight.live = '0;
    flight.error = '0;
    flight.root = '0;
    flight.ptr = '0;
    flight.cand_valid = '0;
    flight.cand = '0;
    flight.ovf_result = '0;
    flight.scrub_family = 1'b0;
    flight.scrub_stage = 0;
    flight.scrub_ptr = 0;
    flight.scrub_vrf = 0;
    return flight;
  endfunction
  logic [WAVE_ID_W-1:0] bubble_id;
  int wave_serial;
  int waves_in_flight_max;
  int scrub_waves;
  bit offer_waiting;
  hem_wave_t offer_held;

  int fault_wave;  // write wave whose writes are dropped, to prove the checks see it
  int write_wave_count;

  function automatic bit write_waves_in_flight();
    foreach (flights[i]) if (!flights[i].scrub && flights[i].writes) return 1'b1;
    return 1'b0;
  endfunction

  // TREE WALK AND STRUCTURE
  typedef struct packed {
    logic [STAGE_W-1:0] stage;
    logic [PTR_W-1:0]   ptr;
    logic [COUNT_W:0]   next;
    logic               descended;
  } walk_frame_t;

  function automatic string table_text(logic family, int unsigned vrf);
    return $sformatf("%s vrf %0d", family ? "v6" : "v4", vrf);
  endfunction

  function automatic bit node_visit(logic family, int unsigned stage, int unsigned ptr, bit is_root,
                                    bit final_check, string where, ref bit seen[int],
                                    ref int words[$]);
    return env_impl::node_visit(family, stage, ptr, is_root, final_check, where, seen, words);
  endfunction

  // In-order walk of one tree. Returns 0 when the structure is broken.
  function automatic bit walk_tree(logic family, int unsigned vrf, bit final_check,
                                   ref hem_entry_t entries[$], ref int words[$]);
    return env_impl::walk_tree(family, vrf, final_check, entries, words);
  endfunction

  function automatic void dump_entries(string title, ref hem_entry_t entries[$]);
    $display("    %s (%0d):", title, entries.size());
    foreach (entries[i]) $display("      %0d %s", i, entry_text(entries[i]));
  endfunction

  // Tree of one table against the entries its routes call for.
  function automatic void check_tree(logic family, int unsigned vrf, ref bit reach[int]);
    env_impl::check_tree(family, vrf, reach);
  endfunction

  function automatic void check_default(logic family, int unsigned vrf);
    env_impl::check_default(family, vrf);
  endfunction

  function automatic string ovf_name(int unsigned vrf, logic [KEY_W-1:0] prefix, int unsigned len);
    return $sformatf("%0d/%h/%0d", vrf, prefix & prefix_mask(FAM_V6, len), len);
  endfunction

  function automatic void check_ovf();
    env_impl::check_ovf();
  endfunction

  // Every tree, default entry, overflow entry, word owner and route count.
  function automatic void check_all();
    env_impl::check_all();
  endfunction

  // LOOKUPS THROUGH THE BEHAVIOURAL TABLES
  function automatic void tree_search(logic family, int unsigned vrf, logic [ADDR_W-1:0] addr,
                                      logic [CODE_W-1:0] code, output bit cand_valid,
                                      output hem_value_t cand);
    env_impl::tree_search(family, vrf, addr, code, cand_valid, cand);
  endfunction

  function automatic answer_t model_lookup(logic family, int unsigned vrf, logic [KEY_W-1:0] key);
    return env_impl::model_lookup(family, vrf, key);
  endfunction

  // Each key must answer as the old table or as the new one.
  function automatic void check_lookups(logic family, int unsigned vrf,
                                        ref logic [KEY_W-1:0] keys[$], ref route_t old_table[$],
                                        ref route_t new_table[$], input string what);
    env_impl::check_lookups(family, vrf, keys, old_table, new_table, what);
  endfunction

  function automatic void add_tree_keys(logic family, logic [ADDR_W-1:0] start,
                                        logic [ADDR_W-1:0] last, ref logic [KEY_W-1:0] keys[$]);
    env_impl::add_tree_keys(family, start, last, keys);
  endfunction

  function automatic void add_ovf_keys(route_t route, ref logic [KEY_W-1:0] keys[$]);
    env_impl::add_ovf_keys(route, keys);
  endfunction

  function automatic void add_random_keys(logic family, int unsigned count,
                                          ref logic [KEY_W-1:0] keys[$]);
    env_impl::add_random_keys(family, count, keys);
  endfunction

  // Keys of one table: the ends of its routes and their neighbours, plus random keys.
  function automatic void table_keys(logic family, int unsigned vrf, int unsigned limit,
                                     ref logic [KEY_W-1:0] keys[$]);
    env_impl::table_keys(family, vrf, limit, keys);
  endfunction

  // Nodes of a small tree, one per line, for failure reports.
  function automatic string tree_dump(logic family, int unsigned vrf);
    return env_impl::tree_dump(family, vrf);
  endfunction

  // REFERENCE B-TREE INSERT
  // The tree is copied with child fields holding indices into the copy. A
  // node takes one entry more than it can hold while it splits.
  hem_node_t copy_node[$];
  int copy_stage[$];
  int copy_root;
  int copy_splits;

  function automatic void copy_tree(logic family, int unsigned vrf);
    env_impl::copy_tree(family, vrf);
  endfunction

  // Inserts one entry with plain splits. Returns 0 when the root would have
  // to split at the top stage of the family.
  function automatic bit copy_insert(logic family, hem_entry_t entry);
    return env_impl::copy_insert(family, entry);
  endfunction

  // An insert of new entries whose splits reach past the top stage must be
  // refused as tree full. The boundary goes in first, then the start entry.
  function automatic bit ref_tree_full(route_t route, ref hem_entry_t present[$]);
    return env_impl::ref_tree_full(route, present);
  endfunction

  // Words on the search path of {addr, code}.
  function automatic void path_words(logic family, int unsigned vrf, logic [ADDR_W-1:0] addr,
                                     logic [CODE_W-1:0] code, ref bit on_path[int]);
    env_impl::path_words(family, vrf, addr, code, on_path);
  endfunction

  // Which shape of delete the tree gives the route, when one removal pass
  // cannot carry it out, or "".
  function automatic string ref_delete_shape(route_t route);
    return env_impl::ref_delete_shape(route);
  endfunction

  // PRELOADED TREES
  // Writes the tree of a route set straight into the memories: one leaf, or a
  // root over leaves of the given sizes. The words come from the allocator
  // model, so ownership checks cover them.
  function automatic void preload_table(logic family, int unsigned vrf, ref route_t added[$],
                                        input int leaf_sizes[$]);
    env_impl::preload_table(family, vrf, added, leaf_sizes);
  endfunction

  // Three levels: a root over internal nodes of inner_sizes entries, whose
  // children are the leaves of leaf_sizes in order.
  function automatic void preload_levels(logic family, int unsigned vrf, ref route_t added[$],
                                         input int inner_sizes[$], input int leaf_sizes[$]);
    env_impl::preload_levels(family, vrf, added, inner_sizes, leaf_sizes);
  endfunction

  // Host routes two addresses apart from base, each a start and a boundary
  // entry, plus one host route at the all-ones address when the count is odd.
  function automatic void host_routes(logic family, int unsigned vrf, logic [ADDR_W-1:0] base,
                                      int unsigned entries, ref route_t added[$]);
    env_impl::host_routes(family, vrf, base, entries, added);
  endfunction

  // Builds a tree whose root sits at root_stage with root_count entries. The
  // nodes on the rightmost path are full when full_path is set, and every
  // other node holds the minimum. Nodes are laid out breadth first, filled
  // in order, then written.
  function automatic void preload_shape(logic family, int unsigned vrf, int unsigned root_stage,
                                        int unsigned root_count, bit full_path,
                                        logic [ADDR_W-1:0] base);
    env_impl::preload_shape(family, vrf, root_stage, root_count, full_path, base);
  endfunction

  // Takes a table out of the memories and the reference behind the engine's
  // back, returning its words, so that later checks stay short.
  function automatic void unload_table(logic family, int unsigned vrf);
    env_impl::unload_table(family, vrf);
  endfunction

  // VRF MAP MODEL
  function automatic void map_step(hem_map_req_t query, hem_route_delta_t delta);
    env_impl::map_step(query, delta);
  endfunction

  // ALLOCATOR MODEL
  typedef enum int {
    ADM_GRANT,
    ADM_WAIT,
    ADM_NO_SPACE,
    ADM_CAP
  } adm_verdict_e;

  // Words not charged to the partition (count - shadow) must leave the
  // reserve on the free list. Shadow words may use it. When the request fits
  // only once deferred free has drained, the answer waits.
  function automatic adm_verdict_e adm_decide();
    return env_impl::adm_decide();
  endfunction

  function automatic void adm_check(hem_adm_req_t request);
    env_impl::adm_check(request);
  endfunction

  // Returns 1 once the answer is driven.
  function automatic bit adm_answer();
    return env_impl::adm_answer();
  endfunction

  // A freed word must be unlinked in the table after every wave taken so far.
  function automatic void free_link_check(int word, int vrf);
    env_impl::free_link_check(word, vrf);
  endfunction

  function automatic void free_word(hem_free_t free);
    env_impl::free_word(free);
  endfunction

  function automatic void alloc_step(logic adm_valid, hem_adm_req_t adm, logic adm_release,
                                     logic pop_valid, logic [CLASS_W-1:0] pop_class,
                                     logic free_valid, logic free_ready, hem_free_t free);
    env_impl::alloc_step(adm_valid, adm, adm_release, pop_valid, pop_class, free_valid, free_ready, free);
  endfunction

  // SEQUENCER AND LANES
  function automatic int memory_id(hem_wave_op_t op);
    case (op.target)
      TGT_NODE: return int'(op.family) * MAX_STAGES + int'(op.stage);
      TGT_ROOT: return 100;
      TGT_DEFAULT: return 101;
      default: return 102;
    endcase
  endfunction

  function automatic void check_node_write(hem_wave_op_t op);
    hem_node_t node;
    node = op.node;
    if (node.count > max_entries(CFG, op.family)) begin
      fail($sformatf("node write %0d/%0d holds %0d entries", op.stage, op.addr, node.count));
    end
    for (int i = 1; i < node.count && i < MAX_ENTRIES; i++) begin
      if (!entry_before(node.entries[i-1], node.entries[i])) begin
        fail($sformatf(
             "node write %0d/%0d: entries %0d and %0d out of order", op.stage, op.addr, i - 1, i));
      end
    end
  endfunction

  function automatic void wave_accept(hem_wave_t wave, logic [WAVE_ID_W-1:0] id,
                                      hem_vrf_use_t engine_vrf);
    env_impl::wave_accept(wave, id, engine_vrf);
  endfunction

  // The scrubber reads one node word and one root entry in a bubble the
  // engine did not take. Its taps carry its own wave id.
  function automatic void scrub_accept(logic [WAVE_ID_W-1:0] id);
    env_impl::scrub_accept(id);
  endfunction

  function automatic void apply_op(hem_wave_op_t op, bit dropped);
    env_impl::apply_op(op, dropped);
  endfunction

  function automatic void view_apply(hem_wave_op_t op, bit dropped);
    env_impl::view_apply(op, dropped);
  endfunction

  function automatic hem_ovf_probe_rsp_t ovf_probe_search(hem_ovf_probe_t probe,
                                                           logic [WAVE_ID_W-1:0] id);
    return env_impl::ovf_probe_search(probe, id);
  endfunction

  function automatic void tap_node_both(logic family, int unsigned stage, int unsigned ptr,
                                        logic [WAVE_ID_W-1:0] id);
    env_impl::tap_node_both(family, stage, ptr, id);
  endfunction

  // Memory accesses of cycle k of one bubble; taps go out in the next cycle.
  function automatic void wave_cycle(inout flight_t flight, input int unsigned k);
    env_impl::wave_cycle(flight, k);
  endfunction

  // When a write wave is done its writes join the view, and every key of the
  // command must answer as the table before the command or after it.
  function automatic void wave_finish(flight_t flight);
    env_impl::wave_finish(flight);
  endfunction

  // The tap array is too wide for one fill literal.
  function automatic void clear_tap_nodes();
    for (int lane = 0; lane < 2; lane++) begin
      for (int family = 0; family < 2; family++) begin
        for (int stage = 0; stage < MAX_STAGES; stage++) drv_tap_node[lane][family][stage] = '0;
      end
    end
  endfunction

  // The sequencer numbers every slot-0 bubble. It takes the engine's wave in
  // every slot 0 but the scrubber's frames, so up to three are in flight.
  function automatic void lanes_step(logic [SLOT_W-1:0] slot, logic wave_ready,
                                     logic [WAVE_ID_W-1:0] wave_id, logic wave_valid,
                                     hem_wave_t wave, hem_vrf_use_t engine_vrf);
    env_impl::lanes_step(slot, wave_ready, wave_id, wave_valid, wave, engine_vrf);
  endfunction

  // Kept out of line, so that the simulator compiles each body once.
  class env_impl;

    static function automatic int take_word(int unsigned class_id, int unsigned vrf, int unsigned part);
      int pick;
      int ptr;
      int word;
      if (free_list[class_id].size() == 0) return -1;
      pick = free_list[class_id].size() - 1;
      if (random_below(10) < 3) pick = int'(random_below(free_list[class_id].size()));
      ptr = free_list[class_id][pick];
      free_list[class_id][pick] = free_list[class_id][$];
      void'(free_list[class_id].pop_back());
      word = word_id(class_id, ptr);
      word_state[word] = WORD_TREE;
      word_vrf[word] = int'(vrf);
      word_part[word] = int'(part);
      part_used[part][class_id]++;
      return ptr;
    endfunction

    static function automatic bit node_visit(logic family, int unsigned stage, int unsigned ptr, bit is_root,
                                      bit final_check, string where, ref bit seen[int],
                                      ref int words[$]);
      hem_node_t node;
      int word;
      bit ok;
      ok = 1'b1;
      if (!has_memory(CFG, family, stage) || ptr >= depth(CFG, family, stage)) begin
        fail($sformatf("%s: node pointer %0d at stage %0d is outside the memory", where, ptr, stage));
        return 1'b0;
      end
      word = word_id(class_of(family, stage), ptr);
      if (seen.exists(word)) begin
        fail($sformatf("%s: word %0d of stage %0d is linked twice", where, ptr, stage));
        return 1'b0;
      end
      seen[word] = 1'b1;
      words.push_back(word);
      node = node_read(family, stage, ptr);
      if (node.count > max_entries(CFG, family)) begin
        fail($sformatf("%s: node %0d/%0d holds %0d entries", where, stage, ptr, node.count));
        return 1'b0;
      end
      if (node.count == 0) begin
        fail($sformatf("%s: linked node %0d/%0d is empty", where, stage, ptr));
        return 1'b0;
      end
      if (final_check && !is_root && node.count < min_entries(CFG, family)) begin
        fail($sformatf(
             "%s: node %0d/%0d holds %0d entries, below the minimum %0d",
             where,
             stage,
             ptr,
             node.count,
             min_entries(
                 CFG, family
             )
             ));
        ok = 1'b0;
      end
      for (int i = 0; i < node.count; i++) begin
        if (node.entries[i].addr > addr_ones(
                family
            ) || node.entries[i].code > tree_width(
                family
            )) begin
          fail($sformatf(
               "%s: node %0d/%0d entry %0d %s is outside the key space",
               where,
               stage,
               ptr,
               i,
               entry_text(
                   node.entries[i]
               )
               ));
          ok = 1'b0;
        end
        if (i > 0 && !entry_before(node.entries[i-1], node.entries[i])) begin
          fail($sformatf(
               "%s: node %0d/%0d entries %0d and %0d are out of order", where, stage, ptr, i - 1, i));
          ok = 1'b0;
        end
      end
      return ok;
    endfunction

    static function automatic bit walk_tree(logic family, int unsigned vrf, bit final_check,
                                     ref hem_entry_t entries[$], ref int words[$]);
      hem_root_t root;
      walk_frame_t trail[$];
      walk_frame_t frame;
      hem_node_t node;
      logic [PTR_W-1:0] child;
      bit seen[int];
      bit ok;
      string where;
      ok = 1'b1;
      where = table_text(family, vrf);
      entries.delete();
      words.delete();
      root = root_read(family, vrf);
      if (!root.valid) return 1'b1;
      if (!node_visit(family, root.stage, root.ptr, 1'b1, final_check, where, seen, words))
        return 1'b0;
      trail.push_back('{stage: root.stage, ptr: root.ptr, next: '0, descended: 1'b0});
      while (trail.size() > 0) begin
        frame = trail[$];
        node  = node_read(family, frame.stage, frame.ptr);
        if (frame.stage == LEAF_STAGE) begin
          for (int i = 0; i < node.count; i++) entries.push_back(node.entries[i]);
          void'(trail.pop_back());
        end else if (!frame.descended) begin
          frame.descended = 1'b1;
          trail[trail.size()-1] = frame;
          child = node.children[frame.next];
          if (!node_visit(
                  family, frame.stage + 1, child, 1'b0, final_check, where, seen, words
              )) begin
            return 1'b0;
          end
          trail.push_back('{stage: frame.stage + 1'b1, ptr: child, next: '0, descended: 1'b0});
        end else if (frame.next < node.count) begin
          entries.push_back(node.entries[frame.next]);
          frame.next++;
          frame.descended = 1'b0;
          trail[trail.size()-1] = frame;
        end else begin
          void'(trail.pop_back());
        end
      end
      for (int i = 1; i < entries.size(); i++) begin
        if (!entry_before(entries[i-1], entries[i])) begin
          fail($sformatf(
               "%s: in-order entries %0d %s and %0d %s are not ascending",
               where,
               i - 1,
               entry_text(
                   entries[i-1]
               ),
               i,
               entry_text(
                   entries[i]
               )
               ));
          ok = 1'b0;
        end
      end
      return ok;
    endfunction

    static function automatic void check_tree(logic family, int unsigned vrf, ref bit reach[int]);
      hem_entry_t seen_entries[$];
      hem_entry_t expected[$];
      int words[$];
      int bad;
      if (!walk_tree(family, vrf, 1'b1, seen_entries, words)) return;
      foreach (words[i]) reach[words[i]] = 1'b1;
      ref_entries(routes, family, vrf, expected);
      bad = -1;
      if (seen_entries.size() != expected.size()) begin
        bad = 0;
      end else begin
        foreach (expected[i]) begin
          if (bad < 0 && !entry_same(seen_entries[i], expected[i])) bad = i;
        end
      end
      if (bad >= 0) begin
        fail($sformatf(
             "%s: tree entries differ from the reference (first at %0d)", table_text(family, vrf), bad
             ));
        dump_entries("expected", expected);
        dump_entries("seen", seen_entries);
      end else begin
        pass();
      end
    endfunction

    static function automatic void check_default(logic family, int unsigned vrf);
      hem_default_t seen;
      int index;
      seen  = default_read(family, vrf);
      index = find_route(routes, family, vrf, '0, 0);
      if (index < 0 && seen.valid) begin
        fail($sformatf("%s: default entry valid without a default route", table_text(family, vrf)));
      end else if (index >= 0 && (!seen.valid || seen.next_hop != routes[index].next_hop)) begin
        fail($sformatf(
             "%s: default entry %0d/%0h, expected next hop %0h",
             table_text(
                 family, vrf
             ),
             seen.valid,
             seen.next_hop,
             routes[index].next_hop
             ));
      end else begin
        pass();
      end
    endfunction

    static function automatic void check_ovf();
      int seen_count[string];
      int seen_hop[string];
      string name;
      bit ok;
      ok = 1'b1;
      foreach (ovf_mem[i]) begin
        if (ovf_mem[i].valid) begin
          name = ovf_name(ovf_mem[i].vrf, ovf_mem[i].prefix, ovf_mem[i].len);
          seen_count[name] = seen_count.exists(name) ? seen_count[name] + 1 : 1;
          seen_hop[name] = int'(ovf_mem[i].next_hop);
          if (!word_owned(CLASS_OVF, i, ovf_mem[i].vrf)) begin
            fail($sformatf(
                 "overflow entry %0d is valid but its index is not allocated to vrf %0d",
                 i,
                 ovf_mem[i].vrf
                 ));
            ok = 1'b0;
          end
        end
      end
      foreach (routes[i]) begin
        if (route_kind(routes[i].family, routes[i].len) == KIND_OVF) begin
          name = ovf_name(routes[i].vrf, routes[i].prefix, routes[i].len);
          if (!seen_count.exists(name)) begin
            fail($sformatf("overflow route %s is missing from the table", route_text(routes[i])));
            ok = 1'b0;
          end else begin
            if (seen_count[name] != 1 || seen_hop[name] != int'(routes[i].next_hop)) begin
              fail($sformatf(
                   "overflow route %s held %0d times with next hop %0h",
                   route_text(
                       routes[i]
                   ),
                   seen_count[name],
                   seen_hop[name]
                   ));
              ok = 1'b0;
            end
            seen_count.delete(name);
          end
        end
      end
      foreach (seen_count[key]) begin
        fail($sformatf("overflow table holds %s, which is not a route", key));
        ok = 1'b0;
      end
      if (ok) pass();
    endfunction

    static function automatic void check_all();
      bit tables[int];
      bit reach[int];
      int counts[int];
      int index;
      logic family;
      int unsigned vrf;
      foreach (routes[i]) begin
        tables[table_index(routes[i].family, routes[i].vrf)] = 1'b1;
        counts[routes[i].vrf] = counts.exists(routes[i].vrf) ? counts[routes[i].vrf] + 1 : 1;
      end
      foreach (root_mem[key]) if (root_mem[key].valid) tables[key] = 1'b1;
      foreach (default_mem[key]) if (default_mem[key].valid) tables[key] = 1'b1;
      foreach (tables[key]) begin
        family = key[VRF_W];
        vrf = key & ((1 << VRF_W) - 1);
        check_tree(family, vrf, reach);
        check_default(family, vrf);
      end
      check_ovf();

      foreach (word_state[word]) begin
        index = word / NODE_SPACE;
        if (index != CLASS_OVF && word_state[word] == WORD_TREE && !reach.exists(word)) begin
          fail($sformatf(
               "word %0d of class %0d is allocated but linked in no tree", word % NODE_SPACE, index));
        end
      end
      foreach (reach[word]) begin
        if (!word_state.exists(word) || word_state[word] != WORD_TREE) begin
          fail($sformatf(
               "word %0d of class %0d is linked but not allocated",
               word % NODE_SPACE,
               word / NODE_SPACE
               ));
        end else if (!tables.exists(
                table_index(class_family(word / NODE_SPACE), word_vrf[word])
            )) begin
          fail($sformatf(
               "word %0d of class %0d belongs to vrf %0d",
               word % NODE_SPACE,
               word / NODE_SPACE,
               word_vrf[word]
               ));
        end
      end

      foreach (route_count[key]) begin
        if (!counts.exists(key) && route_count[key] != 0) begin
          fail($sformatf("vrf %0d: route count %0d, expected 0", key, route_count[key]));
        end
      end
      foreach (counts[key]) begin
        if (count_of(key) != counts[key]) begin
          fail($sformatf("vrf %0d: route count %0d, expected %0d", key, count_of(key), counts[key]));
        end else begin
          pass();
        end
      end
    endfunction

    static function automatic void tree_search(logic family, int unsigned vrf, logic [ADDR_W-1:0] addr,
                                        logic [CODE_W-1:0] code, output bit cand_valid,
                                        output hem_value_t cand);
      hem_root_t root;
      hem_node_t node;
      logic [COUNT_W:0] rank;
      logic [PTR_W-1:0] ptr;
      cand_valid = 1'b0;
      cand = '0;
      root = root_read(family, vrf);
      if (!root.valid) return;
      ptr = root.ptr;
      for (int unsigned stage = root.stage; stage < CFG.stages; stage++) begin
        if (!has_memory(CFG, family, stage) || ptr >= depth(CFG, family, stage)) return;
        node = node_read(family, stage, ptr);
        rank = node_rank(node, addr, code);
        if (rank > 0) begin
          cand_valid = 1'b1;
          cand = node.entries[rank-1].value;
        end
        ptr = node.children[rank];
      end
    endfunction

    static function automatic answer_t model_lookup(logic family, int unsigned vrf, logic [KEY_W-1:0] key);
      answer_t answer;
      hem_default_t dflt;
      hem_value_t cand;
      bit cand_valid;
      int best;
      best = -1;
      if (family == FAM_V6) begin
        foreach (ovf_mem[i]) begin
          if (ovf_mem[i].valid && ovf_mem[i].vrf == vrf && (key & prefix_mask(
                  FAM_V6, ovf_mem[i].len
              )) == (ovf_mem[i].prefix & prefix_mask(
                  FAM_V6, ovf_mem[i].len
              )) && (best < 0 || ovf_mem[i].len > ovf_mem[best].len)) begin
            best = i;
          end
        end
      end
      tree_search(family, vrf, tree_addr(family, key), '1, cand_valid, cand);
      dflt   = default_read(family, vrf);
      answer = '{status: RSP_MISS, len: '0, next_hop: '0};
      if (best >= 0) begin
        answer = '{status: RSP_HIT, len: ovf_mem[best].len, next_hop: ovf_mem[best].next_hop};
      end else if (cand_valid && cand.len != 0) begin
        answer = '{status: RSP_HIT, len: LEN_W'(cand.len), next_hop: cand.next_hop};
      end else if (dflt.valid) begin
        answer = '{status: RSP_DEFAULT, len: '0, next_hop: dflt.next_hop};
      end
      return answer;
    endfunction

    static function automatic void check_lookups(logic family, int unsigned vrf,
                                          ref logic [KEY_W-1:0] keys[$], ref route_t old_table[$],
                                          ref route_t new_table[$], input string what);
      answer_t seen;
      answer_t old_answer;
      answer_t new_answer;
      int bad;
      bad = 0;
      foreach (keys[i]) begin
        seen = model_lookup(family, vrf, keys[i]);
        old_answer = ref_lookup(old_table, family, vrf, keys[i]);
        if (seen == old_answer) continue;
        new_answer = ref_lookup(new_table, family, vrf, keys[i]);
        if (seen == new_answer) continue;
        bad++;
        if (bad <= 4) begin
          fail($sformatf(
               "%s: %s key %h answers %s, expected %s or %s",
               what,
               table_text(
                   family, vrf
               ),
               keys[i],
               answer_text(
                   seen
               ),
               answer_text(
                   old_answer
               ),
               answer_text(
                   new_answer
               )
               ));
        end
      end
      if (bad == 0) pass();
    endfunction

    static function automatic void add_tree_keys(logic family, logic [ADDR_W-1:0] start,
                                          logic [ADDR_W-1:0] last, ref logic [KEY_W-1:0] keys[$]);
      logic [ADDR_W-1:0] addr[$];
      logic [ KEY_W-1:0] low;
      addr.push_back(start);
      addr.push_back(last);
      addr.push_back(start + ((last - start) >> 1));
      if (start != 0) addr.push_back(start - 1'b1);
      if (last != addr_ones(family)) addr.push_back(last + 1'b1);
      if (last != start) begin
        addr.push_back(start + 1'b1);
        addr.push_back(last - 1'b1);
        addr.push_back(start + (random64() % (last - start + 1'b1)));
      end
      foreach (addr[i]) begin
        low = family == FAM_V6 ? (random128() >> tree_width(FAM_V6)) : '0;
        keys.push_back(addr_key(family, addr[i]) | low);
      end
    endfunction

    static function automatic void add_ovf_keys(route_t route, ref logic [KEY_W-1:0] keys[$]);
      logic [KEY_W-1:0] mask;
      logic [KEY_W-1:0] last;
      mask = prefix_mask(FAM_V6, route.len);
      last = route.prefix | ~mask;
      keys.push_back(route.prefix);
      keys.push_back(last);
      keys.push_back(route.prefix | (random128() & ~mask));
      if (route.prefix != 0) keys.push_back(route.prefix - 1'b1);
      if (last != '1) keys.push_back(last + 1'b1);
    endfunction

    static function automatic void add_random_keys(logic family, int unsigned count,
                                            ref logic [KEY_W-1:0] keys[$]);
      for (int unsigned i = 0; i < count; i++) begin
        keys.push_back(family == FAM_V6 ? random128() : KEY_W'(random64() & addr_ones(family)));
      end
    endfunction

    static function automatic void table_keys(logic family, int unsigned vrf, int unsigned limit,
                                       ref logic [KEY_W-1:0] keys[$]);
      route_t selected[$];
      keys.delete();
      table_routes(routes, family, vrf, selected);
      while (selected.size() > limit) selected.delete(random_below(selected.size()));
      foreach (selected[i]) begin
        case (route_kind(
            family, selected[i].len
        ))
          KIND_TREE: add_tree_keys(family, route_start(selected[i]), route_end(selected[i]), keys);
          KIND_OVF:  add_ovf_keys(selected[i], keys);
          default:   ;
        endcase
      end
      add_random_keys(family, 6, keys);
    endfunction

    static function automatic string tree_dump(logic family, int unsigned vrf);
      hem_entry_t entries[$];
      int words[$];
      hem_node_t node;
      string text;
      void'(walk_tree(family, vrf, 1'b0, entries, words));
      text = "";
      if (words.size() > 16) return "      (more than 16 nodes)\n";
      foreach (words[w]) begin
        node = node_read(family, class_stage(words[w] / NODE_SPACE), words[w] % NODE_SPACE);
        text = {text, $sformatf("      node %0d/%0d:", class_stage(words[w] / NODE_SPACE),
                                words[w] % NODE_SPACE)};
        for (int i = 0; i < node.count; i++) text = {text, " ", entry_text(node.entries[i])};
        text = {text, "\n"};
      end
      return text;
    endfunction

    static function automatic void copy_tree(logic family, int unsigned vrf);
      hem_root_t root;
      hem_node_t node;
      int next;
      copy_node.delete();
      copy_stage.delete();
      copy_root = -1;
      root = root_read(family, vrf);
      if (!root.valid) return;
      copy_node.push_back(node_read(family, root.stage, root.ptr));
      copy_stage.push_back(root.stage);
      copy_root = 0;
      next = 0;
      while (next < copy_node.size()) begin
        node = copy_node[next];
        if (copy_stage[next] < LEAF_STAGE) begin
          for (int i = 0; i <= node.count; i++) begin
            copy_node.push_back(node_read(family, copy_stage[next] + 1, node.children[i]));
            copy_stage.push_back(copy_stage[next] + 1);
            node.children[i] = PTR_W'(copy_node.size() - 1);
          end
          copy_node[next] = node;
        end
        next++;
      end
    endfunction

    static function automatic bit copy_insert(logic family, hem_entry_t entry);
      int path[$];
      int index;
      int right;
      int middle;
      int count;
      logic [COUNT_W:0] rank;
      hem_entry_t items[$];
      int kids[$];
      hem_node_t node;
      hem_node_t half;
      if (copy_root < 0) begin
        node = '0;
        node.count = 1;
        node.entries[0] = entry;
        copy_node.push_back(node);
        copy_stage.push_back(LEAF_STAGE);
        copy_root = copy_node.size() - 1;
        return 1'b1;
      end
      index = copy_root;
      forever begin
        path.push_back(index);
        if (copy_stage[index] == LEAF_STAGE) break;
        rank  = node_rank(copy_node[index], entry.addr, entry.code);
        index = copy_node[index].children[rank];
      end
      right = -1;
      for (int level = path.size() - 1; level >= 0; level--) begin
        index = path[level];
        node = copy_node[index];
        count = node.count;
        rank = node_rank(node, entry.addr, entry.code);
        items.delete();
        kids.delete();
        for (int i = 0; i < count; i++) items.push_back(node.entries[i]);
        items.insert(rank, entry);
        for (int i = 0; i <= count; i++) kids.push_back(node.children[i]);
        if (right >= 0) kids.insert(rank + 1, right);
        if (count + 1 <= max_entries(CFG, family)) begin
          node.count = COUNT_W'(count + 1);
          foreach (items[i]) node.entries[i] = items[i];
          foreach (kids[i]) node.children[i] = PTR_W'(kids[i]);
          copy_node[index] = node;
          return 1'b1;
        end

        // split around the middle entry
        copy_splits++;
        middle = (count + 1) / 2;
        node = '0;
        half = '0;
        node.count = COUNT_W'(middle);
        half.count = COUNT_W'(count - middle);
        for (int i = 0; i < middle; i++) node.entries[i] = items[i];
        for (int i = middle + 1; i <= count; i++) half.entries[i-middle-1] = items[i];
        if (right >= 0) begin
          for (int i = 0; i <= middle; i++) node.children[i] = PTR_W'(kids[i]);
          for (int i = middle + 1; i <= count + 1; i++) half.children[i-middle-1] = PTR_W'(kids[i]);
        end
        copy_node[index] = node;
        copy_node.push_back(half);
        copy_stage.push_back(copy_stage[index]);
        right = copy_node.size() - 1;
        entry = items[middle];
        if (level == 0) begin
          if (copy_stage[index] <= first_stage(CFG, family)) return 1'b0;
          node = '0;
          node.count = 1;
          node.entries[0] = entry;
          node.children[0] = PTR_W'(index);
          node.children[1] = PTR_W'(right);
          copy_node.push_back(node);
          copy_stage.push_back(copy_stage[index] - 1);
          copy_root = copy_node.size() - 1;
        end
      end
      return 1'b1;
    endfunction

    static function automatic bit ref_tree_full(route_t route, ref hem_entry_t present[$]);
      hem_entry_t entry;
      bit has_start;
      bit has_boundary;
      logic [ADDR_W-1:0] last;
      last = route_end(route);
      has_start = 1'b0;
      has_boundary = last == addr_ones(route.family);
      foreach (present[i]) begin
        if (present[i].addr == route_start(route) && present[i].code == route.len) has_start = 1'b1;
        if (!has_boundary && present[i].addr == last + 1'b1 && present[i].code == 0)
          has_boundary = 1'b1;
      end
      copy_splits = 0;
      if (has_start) return 1'b0;
      copy_tree(route.family, route.vrf);
      if (!has_boundary) begin
        entry = '0;
        entry.addr = last + 1'b1;
        if (!copy_insert(route.family, entry)) return 1'b1;
      end
      entry = '0;
      entry.addr = route_start(route);
      entry.code = CODE_W'(route.len);
      return !copy_insert(route.family, entry);
    endfunction

    static function automatic void path_words(logic family, int unsigned vrf, logic [ADDR_W-1:0] addr,
                                       logic [CODE_W-1:0] code, ref bit on_path[int]);
      hem_root_t root;
      hem_node_t node;
      logic [PTR_W-1:0] ptr;
      root = root_read(family, vrf);
      if (!root.valid) return;
      ptr = root.ptr;
      for (int unsigned stage = root.stage; stage < CFG.stages; stage++) begin
        on_path[word_id(class_of(family, stage), ptr)] = 1'b1;
        node = node_read(family, stage, ptr);
        ptr  = node.children[node_rank(node, addr, code)];
      end
    endfunction

    static function automatic string ref_delete_shape(route_t route);
      bit start_path[int];
      bit boundary_path[int];
      hem_node_t node;
      hem_entry_t entry;
      logic [ADDR_W-1:0] start;
      logic [ADDR_W-1:0] high;
      bit has_boundary;
      bit start_inside;  // held in an internal node
      bit boundary_inside;
      bit boundary_last;  // the boundary ends no other route
      bit boundary_off;  // its node is off the start entry's path
      bit own_path[int];
      int start_leaf;
      int boundary_leaf;
      int left;
      start = route_start(route);
      has_boundary = route_end(route) != addr_ones(route.family);
      high = has_boundary ? route_end(route) + 1'b1 : route_end(route);
      if (!root_read(route.family, route.vrf).valid) return "";
      path_words(route.family, route.vrf, start, CODE_W'(route.len), start_path);
      if (has_boundary) path_words(route.family, route.vrf, high, '0, boundary_path);
      start_leaf = -1;
      boundary_leaf = -1;
      foreach (start_path[w]) if (class_stage(w / NODE_SPACE) == LEAF_STAGE) start_leaf = w;
      foreach (boundary_path[w]) if (class_stage(w / NODE_SPACE) == LEAF_STAGE) boundary_leaf = w;
      own_path = start_path;
      foreach (boundary_path[w]) start_path[w] = 1'b1;

      // entries of [s, e+1] in internal nodes of the paths
      start_inside = 1'b0;
      boundary_inside = 1'b0;
      boundary_last = 1'b0;
      boundary_off = 1'b0;
      foreach (start_path[w]) begin
        if (class_stage(w / NODE_SPACE) == LEAF_STAGE) continue;
        node = node_read(route.family, class_stage(w / NODE_SPACE), w % NODE_SPACE);
        for (int i = 0; i < node.count; i++) begin
          entry = node.entries[i];
          if (entry.addr < start || entry.addr > high) continue;
          if (entry.addr == start && entry.code == route.len) begin
            start_inside = 1'b1;
          end else if (has_boundary && entry.addr == high && entry.code == 0) begin
            boundary_inside = 1'b1;
            boundary_last = entry.aux == hem_value_t'(VALUE_W'(1));
            boundary_off = !own_path.exists(w);
          end
        end
      end
      if (start_inside && boundary_inside) return "start entry and boundary both internal";
      if (has_boundary && start_leaf != boundary_leaf && !boundary_inside)
        return "start and boundary in two leaves";

      // a leaf entry that moves up needs a leaf with an entry left
      if (start_inside || (boundary_inside && boundary_last)) begin
        node = node_read(route.family, LEAF_STAGE, start_leaf % NODE_SPACE);
        left = 0;
        for (int i = 0; i < node.count; i++) begin
          entry = node.entries[i];
          if (entry.addr == start && entry.code == route.len) continue;
          if (has_boundary && entry.addr == high && entry.code == 0 &&
              entry.aux == hem_value_t'(VALUE_W'(1))) begin
            continue;
          end
          left++;
        end
        if (left == 0) return "no leaf entry left to move up";
      end

      // an internal boundary off the start path while the start leaf
      // falls under its minimum
      if (boundary_inside && boundary_off) begin
        node = node_read(route.family, LEAF_STAGE, start_leaf % NODE_SPACE);
        left = 0;
        for (int i = 0; i < node.count; i++) begin
          entry = node.entries[i];
          if (entry.addr == start && entry.code == route.len) continue;
          left++;
        end
        if (left < min_entries(CFG, route.family) &&
            !(root_read(route.family, route.vrf).stage == LEAF_STAGE)) begin
          return "internal boundary off the start path, start leaf under its minimum";
        end
      end

      // the leaf that gives up its last entry must hold the boundary's
      // predecessor
      if (boundary_inside && boundary_last) begin
        hem_entry_t entries[$];
        int words[$];
        int found;
        void'(walk_tree(route.family, route.vrf, 1'b0, entries, words));
        found = -1;
        foreach (entries[i]) begin
          if (entries[i].addr == high && entries[i].code == 0) break;
          if (entries[i].addr == start && entries[i].code == route.len) continue;
          found = i;
        end
        node = node_read(route.family, LEAF_STAGE, start_leaf % NODE_SPACE);
        left = 0;
        for (int i = 0; i < node.count; i++) begin
          if (found >= 0 && node.entries[i] == entries[found]) left++;
        end
        if (left == 0) return "the boundary's predecessor is outside the start entry's leaf";
      end
      return "";
    endfunction

    static function automatic void preload_table(logic family, int unsigned vrf, ref route_t added[$],
                                          input int leaf_sizes[$]);
      hem_entry_t entries[$];
      hem_node_t leaf;
      hem_node_t parent;
      hem_root_t root;
      int total;
      int pos;
      int ptr;
      int parent_ptr;
      foreach (added[i]) begin
        routes.push_back(added[i]);
        route_count[vrf] = count_of(vrf) + 1;
      end
      ref_entries(routes, family, vrf, entries);
      if (leaf_sizes.size() == 0) leaf_sizes.push_back(entries.size());
      total = leaf_sizes.size() - 1;
      foreach (leaf_sizes[i]) total += leaf_sizes[i];
      if (total != entries.size() || leaf_sizes.size() > fanout(CFG, family)) begin
        fail($sformatf(
             "preload of %s: %0d entries do not fit the leaf sizes given",
             table_text(
                 family, vrf
             ),
             entries.size()
             ));
        return;
      end
      root = '0;
      root.valid = 1'b1;
      parent = '0;
      parent_ptr = -1;
      if (leaf_sizes.size() > 1) begin
        parent_ptr = take_word(class_of(family, LEAF_STAGE - 1), vrf, partition_of(vrf));
        parent.count = COUNT_W'(leaf_sizes.size() - 1);
        root.stage = STAGE_W'(LEAF_STAGE - 1);
        root.ptr = PTR_W'(parent_ptr);
      end
      pos = 0;
      foreach (leaf_sizes[i]) begin
        leaf = '0;
        leaf.count = COUNT_W'(leaf_sizes[i]);
        for (int j = 0; j < leaf_sizes[i]; j++) leaf.entries[j] = entries[pos+j];
        pos += leaf_sizes[i];
        ptr = take_word(class_of(family, LEAF_STAGE), vrf, partition_of(vrf));
        node_write(family, LEAF_STAGE, ptr, leaf);
        if (parent_ptr < 0) begin
          root.stage = STAGE_W'(LEAF_STAGE);
          root.ptr   = PTR_W'(ptr);
        end else begin
          parent.children[i] = PTR_W'(ptr);
          if (i < leaf_sizes.size() - 1) begin
            parent.entries[i] = entries[pos];
            pos++;
          end
        end
      end
      if (parent_ptr >= 0) node_write(family, LEAF_STAGE - 1, parent_ptr, parent);
      root_write(family, vrf, root);
    endfunction

    static function automatic void preload_levels(logic family, int unsigned vrf,
                                                  ref route_t added[$], input int inner_sizes[$],
                                                  input int leaf_sizes[$]);
      hem_entry_t entries[$];
      hem_node_t leaf;
      hem_node_t inner;
      hem_node_t top;
      hem_root_t root;
      int total;
      int pos;
      int leaf_next;
      int top_ptr;
      int inner_ptr;
      int leaf_ptr;
      foreach (added[i]) begin
        routes.push_back(added[i]);
        route_count[vrf] = count_of(vrf) + 1;
      end
      ref_entries(routes, family, vrf, entries);
      total = inner_sizes.size() - 1;
      foreach (inner_sizes[i]) total += inner_sizes[i];
      foreach (leaf_sizes[i]) total += leaf_sizes[i];
      if (total != entries.size() || inner_sizes.size() + total_of(inner_sizes) !=
          leaf_sizes.size()) begin
        fail($sformatf("preload of %s: %0d entries do not fit the node sizes given",
                       table_text(family, vrf), entries.size()));
        return;
      end
      top = '0;
      top.count = COUNT_W'(inner_sizes.size() - 1);
      top_ptr = take_word(class_of(family, LEAF_STAGE - 2), vrf, partition_of(vrf));
      pos = 0;
      leaf_next = 0;
      foreach (inner_sizes[i]) begin
        inner = '0;
        inner.count = COUNT_W'(inner_sizes[i]);
        inner_ptr = take_word(class_of(family, LEAF_STAGE - 1), vrf, partition_of(vrf));
        for (int c = 0; c <= inner_sizes[i]; c++) begin
          leaf = '0;
          leaf.count = COUNT_W'(leaf_sizes[leaf_next]);
          for (int j = 0; j < leaf_sizes[leaf_next]; j++) leaf.entries[j] = entries[pos+j];
          pos += leaf_sizes[leaf_next];
          leaf_next++;
          leaf_ptr = take_word(class_of(family, LEAF_STAGE), vrf, partition_of(vrf));
          node_write(family, LEAF_STAGE, leaf_ptr, leaf);
          inner.children[c] = PTR_W'(leaf_ptr);
          if (c < inner_sizes[i]) begin
            inner.entries[c] = entries[pos];
            pos++;
          end
        end
        node_write(family, LEAF_STAGE - 1, inner_ptr, inner);
        top.children[i] = PTR_W'(inner_ptr);
        if (i < inner_sizes.size() - 1) begin
          top.entries[i] = entries[pos];
          pos++;
        end
      end
      node_write(family, LEAF_STAGE - 2, top_ptr, top);
      root = '0;
      root.valid = 1'b1;
      root.stage = STAGE_W'(LEAF_STAGE - 2);
      root.ptr = PTR_W'(top_ptr);
      root_write(family, vrf, root);
    endfunction

    static function automatic int total_of(int values[$]);
      int sum;
      sum = 0;
      foreach (values[i]) sum += values[i];
      return sum;
    endfunction

    static function automatic void host_routes(logic family, int unsigned vrf, logic [ADDR_W-1:0] base,
                                        int unsigned entries, ref route_t added[$]);
      route_t route;
      added.delete();
      for (int unsigned i = 0; i < entries / 2; i++) begin
        route = '0;
        route.family = family;
        route.vrf = VRF_W'(vrf);
        route.prefix = addr_key(family, base + 2 * i);
        route.len = LEN_W'(tree_width(family));
        route.next_hop = NH_W'(i + 1);
        added.push_back(route);
      end
      if (entries % 2 != 0) begin
        route = '0;
        route.family = family;
        route.vrf = VRF_W'(vrf);
        route.prefix = addr_key(family, addr_ones(family));
        route.len = LEN_W'(tree_width(family));
        route.next_hop = NH_W'(entries);
        added.push_back(route);
      end
    endfunction

    static function automatic void preload_shape(logic family, int unsigned vrf, int unsigned root_stage,
                                          int unsigned root_count, bit full_path,
                                          logic [ADDR_W-1:0] base);
      int shape_count[$];
      int shape_stage[$];
      bit shape_path[$];
      int shape_first[$];  // index of child 0
      int shape_ptr[$];
      hem_node_t shape_node[$];
      hem_entry_t entries[$];
      route_t added[$];
      walk_frame_t trail[$];
      walk_frame_t frame;
      hem_root_t root;
      int total;
      int next;
      int used;
      int count;

      // shape
      shape_count.push_back(root_count);
      shape_stage.push_back(root_stage);
      shape_path.push_back(full_path);
      next = 0;
      total = 0;
      while (next < shape_count.size()) begin
        total += shape_count[next];
        shape_first.push_back(-1);
        if (shape_stage[next] < LEAF_STAGE) begin
          shape_first[next] = shape_count.size();
          for (int i = 0; i <= shape_count[next]; i++) begin
            count = shape_path[next] && i == shape_count[next] ? max_entries(CFG, family) :
                min_entries(CFG, family);
            shape_count.push_back(count);
            shape_stage.push_back(shape_stage[next] + 1);
            shape_path.push_back(shape_path[next] && i == shape_count[next]);
          end
        end
        next++;
      end

      // routes and their entries
      host_routes(family, vrf, base, total, added);
      foreach (added[i]) routes.push_back(added[i]);
      route_count[vrf] = count_of(vrf) + added.size();
      ref_entries(routes, family, vrf, entries);
      if (entries.size() != total) begin
        fail($sformatf("preload of %s: %0d entries for a shape of %0d", table_text(family, vrf),
                       entries.size(), total));
        return;
      end

      // words and in-order fill
      foreach (shape_count[i]) begin
        shape_ptr.push_back(take_word(class_of(family, shape_stage[i]), vrf, partition_of(vrf)));
        shape_node.push_back('0);
        shape_node[i].count = COUNT_W'(shape_count[i]);
      end
      foreach (shape_count[i]) begin
        if (shape_first[i] < 0) continue;
        for (int c = 0; c <= shape_count[i]; c++) begin
          shape_node[i].children[c] = PTR_W'(shape_ptr[shape_first[i]+c]);
        end
      end
      used = 0;
      trail.push_back('{stage: '0, ptr: '0, next: '0, descended: 1'b0});
      while (trail.size() > 0) begin
        frame = trail[$];
        if (shape_first[frame.ptr] < 0) begin
          for (int i = 0; i < shape_count[frame.ptr]; i++) begin
            shape_node[frame.ptr].entries[i] = entries[used];
            used++;
          end
          void'(trail.pop_back());
        end else if (!frame.descended) begin
          frame.descended = 1'b1;
          trail[trail.size()-1] = frame;
          trail.push_back('{stage: '0, ptr: PTR_W'(shape_first[frame.ptr] + frame.next), next: '0,
                            descended: 1'b0});
        end else if (frame.next < shape_count[frame.ptr]) begin
          shape_node[frame.ptr].entries[frame.next] = entries[used];
          used++;
          frame.next++;
          frame.descended = 1'b0;
          trail[trail.size()-1] = frame;
        end else begin
          void'(trail.pop_back());
        end
      end
      foreach (shape_node[i]) node_write(family, shape_stage[i], shape_ptr[i], shape_node[i]);
      root = '0;
      root.valid = 1'b1;
      root.stage = STAGE_W'(root_stage);
      root.ptr = PTR_W'(shape_ptr[0]);
      root_write(family, vrf, root);
      $display("[preload] %s: %0d nodes, %0d entries, root at stage %0d", table_text(family, vrf),
               shape_node.size(), total, root_stage);
    endfunction

    static function automatic void unload_table(logic family, int unsigned vrf);
      hem_entry_t entries[$];
      int words[$];
      int removed;
      void'(walk_tree(family, vrf, 1'b0, entries, words));
      foreach (words[i]) begin
        part_used[word_part[words[i]]][words[i]/NODE_SPACE]--;
        word_state.delete(words[i]);
        word_vrf.delete(words[i]);
        word_part.delete(words[i]);
        free_list[words[i]/NODE_SPACE].push_back(words[i] % NODE_SPACE);
      end
      root_write(family, vrf, '0);
      removed = 0;
      for (int i = routes.size() - 1; i >= 0; i--) begin
        if (routes[i].family == family && routes[i].vrf == vrf &&
            route_kind(family, routes[i].len) == KIND_TREE) begin
          routes.delete(i);
          removed++;
        end
      end
      route_count[vrf] = count_of(vrf) - removed;
    endfunction

    static function automatic void map_step(hem_map_req_t query, hem_route_delta_t delta);
      bit answered;
      answered = drv_part_answer.valid;
      drv_part_answer = '0;
      if (answered) begin
        map_pending = 1'b0;
      end else if (map_pending && !query.valid) begin
        fail("partition query dropped before its answer");
        map_pending = 1'b0;
      end else if (map_pending && query.vrf != map_vrf) begin
        fail("partition query changed before its answer");
      end
      if (query.valid && !map_pending && !answered) begin
        map_pending = 1'b1;
        map_vrf = query.vrf;
        map_wait = random_below(4);
      end
      if (map_pending && !answered) begin
        if (map_wait == 0) begin
          drv_part_answer.valid = 1'b1;
          drv_part_answer.ok = map_vrf < CFG.vrfs;
          drv_part_answer.partition = map_vrf < CFG.vrfs ? PART_W'(partition_of(map_vrf)) : '0;
        end else begin
          map_wait--;
        end
      end

      if (delta.valid) begin
        if (!cmd_active || delta.vrf != cmd.vrf) begin
          fail($sformatf("route count change for vrf %0d outside its command", delta.vrf));
        end
        route_count[delta.vrf] = count_of(delta.vrf) + (delta.decrement ? -1 : 1);
        if (count_of(delta.vrf) < 0) fail($sformatf("vrf %0d route count below zero", delta.vrf));
        cmd_delta += delta.decrement ? -1 : 1;
        cmd_delta_count++;
      end
    endfunction

    static function automatic adm_verdict_e adm_decide();
      int unsigned part;
      int charged;
      int count;
      bit now_ok;
      bit later_ok;
      bit cap_ok;
      part = adm_request.partition;
      now_ok = 1'b1;
      later_ok = 1'b1;
      cap_ok = 1'b1;
      for (int unsigned class_id = 0; class_id < NUM_CLASSES; class_id++) begin
        count = adm_request.count[class_id];
        charged = count - int'(adm_request.shadow[class_id]);
        if (count == 0) continue;
        if (charged < 0) charged = 0;
        if ((charged > 0 && charged + class_reserve(class_id) > free_list[class_id].size()) ||
            count > free_list[class_id].size()) begin
          now_ok = 1'b0;
        end
        if ((charged > 0 &&
             charged + class_reserve(class_id) > free_list[class_id].size() + deferred_count[class_id]
            ) || count > free_list[class_id].size() + deferred_count[class_id]) begin
          later_ok = 1'b0;
        end
        if (part < MAX_PARTITIONS && part_used[part][class_id] + charged > part_cap[part][class_id])
          cap_ok = 1'b0;
      end
      if (!cap_ok) return ADM_CAP;
      if (!later_ok) return ADM_NO_SPACE;
      if (!now_ok) return ADM_WAIT;
      return ADM_GRANT;
    endfunction

    static function automatic void adm_check(hem_adm_req_t request);
      bit charged;
      charged = 1'b0;
      for (int unsigned class_id = 0; class_id < NUM_CLASSES; class_id++) begin
        if (request.count[class_id] == 0 && request.shadow[class_id] == 0) continue;
        if (class_depth(class_id) == 0) begin
          fail($sformatf("admission asks for class %0d, which has no memory", class_id));
        end
        if (request.shadow[class_id] > request.count[class_id]) begin
          fail($sformatf("admission of class %0d: %0d shadow words of %0d", class_id,
                         request.shadow[class_id], request.count[class_id]));
        end
        if (request.count[class_id] > request.shadow[class_id]) charged = 1'b1;
      end
      if (charged && cmd.opcode == OP_DELETE) begin
        fail("a delete asks for words charged to the partition, so it could be refused for space");
      end
    endfunction

    static function automatic bit adm_answer();
      adm_verdict_e verdict;
      bit charged;
      verdict = adm_decide();
      if (verdict == ADM_WAIT) begin
        if (cmd_adm_waits == 0) adm_wait_count++;
        cmd_adm_waits++;
        return 1'b0;
      end
      charged = 1'b0;
      for (int unsigned class_id = 0; class_id < NUM_CLASSES; class_id++) begin
        if (adm_request.count[class_id] > adm_request.shadow[class_id]) charged = 1'b1;
      end
      case (verdict)
        ADM_CAP: drv_adm_rsp = '{ok: 1'b0, status: ST_CAP_EXCEEDED};
        ADM_NO_SPACE: drv_adm_rsp = '{ok: 1'b0, status: ST_NO_SPACE};
        default: begin
          drv_adm_rsp = '{ok: 1'b1, status: ST_SUCCESS};
          if (charged && random_below(100) < adm_refuse_pct) begin
            drv_adm_rsp = '{ok: 1'b0, status: random_below(2) != 0 ? ST_NO_SPACE : ST_CAP_EXCEEDED};
          end
        end
      endcase
      if (drv_adm_rsp.ok) begin
        adm_active = 1'b1;
        for (int unsigned class_id = 0; class_id < NUM_CLASSES; class_id++) begin
          promised[class_id] = adm_request.count[class_id];
        end
      end else begin
        cmd_adm_refused = 1'b1;
        cmd_adm_status  = drv_adm_rsp.status;
      end
      return 1'b1;
    endfunction

    static function automatic void free_link_check(int word, int vrf);
      hem_entry_t entries[$];
      int words[$];
      int class_id;
      class_id = word / NODE_SPACE;
      if (class_id == CLASS_OVF) begin
        if (ovf_mem.exists(word % NODE_SPACE) && ovf_mem[word % NODE_SPACE].valid)
          fail($sformatf("overflow entry %0d freed while valid", word % NODE_SPACE));
        return;
      end
      void'(walk_tree(class_family(class_id), vrf, 1'b0, entries, words));
      foreach (words[i]) begin
        if (words[i] == word) begin
          fail($sformatf("word %0d of class %0d freed while still linked", word % NODE_SPACE,
                         class_id));
        end
      end
    endfunction

    static function automatic void free_word(hem_free_t free);
      int word;
      word = word_id(free.class_id, free.ptr);
      if (!cmd_active) fail("word freed outside a command");
      if (free.partition != cmd_part) begin
        fail($sformatf(
             "word freed for partition %0d by a command of partition %0d", free.partition, cmd_part));
      end
      if (class_depth(free.class_id) == 0 || free.ptr >= class_depth(free.class_id)) begin
        fail($sformatf("freed word %0d of class %0d does not exist", free.ptr, free.class_id));
        return;
      end
      if (!word_state.exists(word)) begin
        fail($sformatf("freed word %0d of class %0d was never allocated", free.ptr, free.class_id));
        return;
      end
      if (word_state[word] != WORD_TREE) begin
        fail($sformatf("word %0d of class %0d freed twice", free.ptr, free.class_id));
        return;
      end
      free_link_check(word, word_vrf[word]);
      if (free.partition < MAX_PARTITIONS) part_used[free.partition][free.class_id]--;
      word_state[word] = WORD_DEFERRED;
      deferred_word.push_back(word);
      deferred_release.push_back(cycle + FREE_DELAY);
      deferred_count[free.class_id]++;
      cmd_frees++;
      cmd_class_frees[free.class_id]++;
    endfunction

    static function automatic void alloc_step(logic adm_valid, hem_adm_req_t adm, logic adm_release,
                                       logic pop_valid, logic [CLASS_W-1:0] pop_class,
                                       logic free_valid, logic free_ready, hem_free_t free);
      bit adm_taken;
      bit pop_taken;
      int ptr;
      int word;
      adm_taken = drv_adm_done;
      pop_taken = drv_pop_done;
      drv_adm_done = 1'b0;
      drv_pop_done = 1'b0;

      if (adm_release) begin
        adm_active = 1'b0;
        for (int unsigned class_id = 0; class_id < NUM_CLASSES; class_id++) promised[class_id] = 0;
      end

      // admission
      if (adm_taken) begin
        adm_pending = 1'b0;
      end else if (adm_valid && !adm_pending) begin
        if (!cmd_active) fail("admission outside a command");
        if (adm_active) fail("second admission before the first was released");
        if (adm.partition != cmd_part) begin
          fail($sformatf(
               "admission for partition %0d, command of partition %0d", adm.partition, cmd_part));
        end
        adm_check(adm);
        adm_request = adm;
        cmd_adm_req = adm;
        adm_pending = 1'b1;
        adm_wait = random_below(4);
        cmd_adm_count++;
      end
      if (adm_pending && !adm_taken) begin
        if (adm_wait == 0) begin
          drv_adm_done = adm_answer();
        end else begin
          adm_wait--;
        end
      end

      // pop
      // Up to two pops are in flight, answered in order, one in a cycle.
      if (pop_taken) begin
        void'(pop_word_ptr.pop_front());
        void'(pop_wait.pop_front());
      end
      if (pop_valid) begin
        if (pop_word_ptr.size() >= 2) begin
          fail("pop with two pops in flight");
        end
        if (!adm_active || pop_class >= NUM_CLASSES || promised[pop_class] == 0) begin
          fail($sformatf("pop of class %0d without an admitted word", pop_class));
        end else begin
          promised[pop_class]--;
        end
        ptr = pop_class < NUM_CLASSES ? take_word(pop_class, cmd.vrf, cmd_part) : -1;
        if (ptr < 0) begin
          fail($sformatf("pop of class %0d with an empty free list", pop_class));
          ptr = 0;
        end else begin
          cmd_class_pops[pop_class]++;
        end
        pop_word_ptr.push_back(ptr);
        pop_wait.push_back(random_below(3));
        cmd_pops++;
      end
      if (pop_word_ptr.size() > 0) begin
        if (pop_wait[0] == 0) begin
          drv_pop_done = 1'b1;
          drv_pop_ptr  = PTR_W'(pop_word_ptr[0]);
        end else begin
          pop_wait[0]--;
        end
      end

      // deferred free with backpressure
      if (free_waiting && !free_valid) fail("free withdrawn before it was taken");
      if (free_waiting && free_valid && free != free_held) fail("free changed while waiting");
      if (free_valid && free_ready) free_word(free);
      free_waiting = free_valid && !free_ready;
      free_held = free;
      drv_free_ready = random_below(100) < free_ready_pct;
      while (deferred_word.size() > 0 && deferred_release[0] <= cycle) begin
        word = deferred_word.pop_front();
        void'(deferred_release.pop_front());
        word_state.delete(word);
        word_vrf.delete(word);
        word_part.delete(word);
        deferred_count[word/NODE_SPACE]--;
        free_list[word/NODE_SPACE].push_back(word % NODE_SPACE);
      end
    endfunction

    static function automatic void wave_accept(hem_wave_t wave, logic [WAVE_ID_W-1:0] id,
                                        hem_vrf_use_t engine_vrf);
      bit used[int];
      bit probing;
      hem_wave_op_t op;
      flight_t flight;
      flight = flight_new();
      flight.wave = wave;
      flight.start = cycle;
      flight.id = id;
      flight.serial = ++wave_serial;
      flight.cmd_serial = cmd_serial;
      probing = wave.probe[0].valid || wave.probe[1].valid;
      if (!cmd_active) fail("wave offered with no command held");
      if (cmd_cpl_posted) fail("wave offered after the completion");
      for (int i = 0; i < WAVE_WRITES; i++) begin
        op = wave.ops[i];
        if (!op.valid) continue;
        if (used.exists(memory_id(op))) fail($sformatf("two operations on one memory (op %0d)", i));
        used[memory_id(op)] = 1'b1;
        if (op.op == MNT_WRITE) flight.writes = 1'b1;
        if (op.op == MNT_NONE || (op.op == MNT_READ && op.target == TGT_OVF)) begin
          fail($sformatf("op %0d: operation %s on target %s", i, op.op.name(), op.target.name()));
        end
        case (op.target)
          TGT_NODE: begin
            if (!has_memory(
                    CFG, op.family, op.stage
                ) || op.addr >= depth(
                    CFG, op.family, op.stage
                )) begin
              fail($sformatf("op %0d: node %0d/%0d is outside the memories", i, op.stage, op.addr));
            end else if (op.op == MNT_WRITE) begin
              if (!word_owned(class_of(op.family, op.stage), op.addr, cmd.vrf)) begin
                fail($sformatf(
                     "op %0d: write to node %0d/%0d, which vrf %0d does not own",
                     i,
                     op.stage,
                     op.addr,
                     cmd.vrf
                     ));
              end
              if (op.family != cmd.family)
                fail($sformatf("op %0d: node write of the other family", i));
              check_node_write(op);
            end
          end
          TGT_ROOT: begin
            if (probing) fail("a probe and a root table operation in one wave");
            if (op.op == MNT_WRITE && (op.family != cmd.family || op.addr != cmd.vrf)) begin
              fail($sformatf("op %0d: root write to %s", i, table_text(op.family, op.addr)));
            end
            if (op.op == MNT_WRITE && op.root.valid && (!has_memory(
                    CFG, op.family, op.root.stage
                ) || !word_owned(
                    class_of(op.family, op.root.stage), op.root.ptr, cmd.vrf
                ))) begin
              fail($sformatf(
                   "op %0d: root points at %0d/%0d, not a word of vrf %0d",
                   i,
                   op.root.stage,
                   op.root.ptr,
                   cmd.vrf
                   ));
            end
          end
          TGT_DEFAULT: begin
            if (probing) fail("a probe and a default table operation in one wave");
            if (op.op == MNT_WRITE && (op.family != cmd.family || op.addr != cmd.vrf)) begin
              fail($sformatf("op %0d: default write to %s", i, table_text(op.family, op.addr)));
            end
          end
          default: begin
            if (op.addr >= CFG.ovf_entries || !word_owned(CLASS_OVF, op.addr, cmd.vrf)) begin
              fail($sformatf(
                   "op %0d: overflow write to entry %0d, which vrf %0d does not own",
                   i,
                   op.addr,
                   cmd.vrf
                   ));
            end
            if (op.ovf.valid && (op.ovf.vrf != cmd.vrf || op.ovf.len != cmd.len)) begin
              fail($sformatf("op %0d: overflow entry for vrf %0d len %0d", i, op.ovf.vrf, op.ovf.len
                   ));
            end
          end
        endcase
      end
      if (flight.writes && (!engine_vrf.valid || engine_vrf.vrf != cmd.vrf)) begin
        fail("engine_vrf does not show the command's vrf during a write wave");
      end
      if (probing) begin
        cmd_idle_slots = 0;
        cmd_read_slots = -1;
      end else if (!flight.writes && cmd_read_slots < 0) begin
        cmd_read_slots = cmd_idle_slots;
      end
      cmd_waves++;
      if (flight.writes) begin
        cmd_write_waves++;
        write_wave_count++;
      end
      flight.dropped = flight.writes && write_wave_count == fault_wave;
      foreach (wave.ops[i]) view_apply(wave.ops[i], flight.dropped);
      foreach (wave.ops[i]) if (wave.ops[i].valid && wave.ops[i].op == MNT_WRITE) cmd_write_ops++;
      for (int lane = 0; lane < 2; lane++) flight.live[lane] = wave.probe[lane].valid;
      flights.push_back(flight);
    endfunction

    static function automatic void scrub_accept(logic [WAVE_ID_W-1:0] id);
      flight_t flight;
      flight = flight_new();
      flight.start = cycle;
      flight.id = id;
      flight.scrub = 1'b1;
      flight.serial = ++wave_serial;
      flight.scrub_family = random_below(2) != 0;
      flight.scrub_stage = first_stage(CFG, flight.scrub_family) +
          random_below(levels(CFG, flight.scrub_family));
      flight.scrub_ptr = random_below(depth(CFG, flight.scrub_family, flight.scrub_stage));
      flight.scrub_vrf = random_below(CFG.vrfs);
      flights.push_back(flight);
      scrub_waves++;
    endfunction

    static function automatic void apply_op(hem_wave_op_t op, bit dropped);
      if (!op.valid || op.op != MNT_WRITE || dropped) return;
      for (int copy = 0; copy < 2; copy++) begin
        int word;
        case (op.target)
          TGT_NODE: begin
            word = node_index(op.family, op.stage, op.addr);
            if (ecc_bad_node[copy].exists(word)) ecc_bad_node[copy].delete(word);
          end
          TGT_ROOT: begin
            word = table_index(op.family, op.addr);
            if (ecc_bad_root[copy].exists(word)) ecc_bad_root[copy].delete(word);
          end
          TGT_DEFAULT: begin
            word = table_index(op.family, op.addr);
            if (ecc_bad_default[copy].exists(word)) ecc_bad_default[copy].delete(word);
          end
          default: ;
        endcase
      end
      case (op.target)
        TGT_NODE: lane_node_mem[node_index(op.family, op.stage, op.addr)] = op.node;
        TGT_ROOT: lane_root_mem[table_index(op.family, op.addr)] = op.root;
        TGT_DEFAULT: lane_default_mem[table_index(op.family, op.addr)] = op.dflt;
        default: lane_ovf_mem[op.addr] = op.ovf;
      endcase
    endfunction

    static function automatic void view_apply(hem_wave_op_t op, bit dropped);
      if (!op.valid || op.op != MNT_WRITE || dropped) return;
      case (op.target)
        TGT_NODE: node_mem[node_index(op.family, op.stage, op.addr)] = op.node;
        TGT_ROOT: root_mem[table_index(op.family, op.addr)] = op.root;
        TGT_DEFAULT: default_mem[table_index(op.family, op.addr)] = op.dflt;
        default: ovf_mem[op.addr] = op.ovf;
      endcase
    endfunction

    static function automatic hem_ovf_probe_rsp_t ovf_probe_search(hem_ovf_probe_t probe,
                                                             logic [WAVE_ID_W-1:0] id);
      hem_ovf_probe_rsp_t result;
      logic [KEY_W-1:0] mask;
      result = '0;
      result.valid = 1'b1;
      result.wave = id;
      mask = prefix_mask(FAM_V6, probe.len);
      for (int unsigned i = 0; i < CFG.ovf_entries; i++) begin
        if (!lane_ovf_mem.exists(i) || result.hit) continue;
        if (lane_ovf_mem[i].valid && lane_ovf_mem[i].vrf == probe.vrf &&
            lane_ovf_mem[i].len == probe.len &&
            (lane_ovf_mem[i].prefix & mask) == (probe.prefix & mask)) begin
          result.hit   = 1'b1;
          result.index = OVF_IDX_W'(i);
          result.entry = lane_ovf_mem[i];
        end
      end
      return result;
    endfunction

    static function automatic void tap_node_both(logic family, int unsigned stage, int unsigned ptr,
                                          logic [WAVE_ID_W-1:0] id);
      hem_node_t node;
      node = lane_node_read(family, stage, ptr);
      for (int lane = 0; lane < 2; lane++) begin
        drv_tap_node[lane][family][stage] = '{
            valid: 1'b1,
            wave: id,
            ecc: ecc_of(ecc_bad_node[lane].exists(node_index(family, stage, ptr))),
            ptr: PTR_W'(ptr),
            node: node
        };
      end
    endfunction

    static function automatic void wave_cycle(inout flight_t flight, input int unsigned k);
      hem_probe_t probe;
      hem_node_t node;
      hem_wave_op_t op;
      logic [COUNT_W:0] rank;
      bit reads[2][2];
      for (int lane = 0; lane < 2; lane++) begin
        reads[lane][0] = 1'b0;
        reads[lane][1] = 1'b0;
      end

      if (flight.scrub) begin
        if (k == OFF_ROOT) begin
          for (int lane = 0; lane < 2; lane++) begin
            drv_tap_root[lane] = '{
                valid: 1'b1,
                wave: flight.id,
                ecc: ECC_CLEAN,
                root: lane_root_read(flight.scrub_family, flight.scrub_vrf)
            };
          end
        end
        if (k == off_stage(flight.scrub_stage))
          tap_node_both(flight.scrub_family, flight.scrub_stage, flight.scrub_ptr, flight.id);
        if (k == WAVE_END - 1) begin
          drv_wave_done = 1'b1;
          drv_wave_done_id = flight.id;
        end
        return;
      end

      // root table and overflow
      if (k == OFF_ROOT) begin
        for (int lane = 0; lane < 2; lane++) begin
          probe = flight.wave.probe[lane];
          if (!flight.live[lane]) continue;
          flight.root[lane] = lane_root_read(probe.family, probe.vrf);
          flight.ptr[lane] = flight.root[lane].ptr;
          flight.error[lane] = ecc_bad_root[lane].exists(table_index(probe.family, probe.vrf));
          drv_tap_root[lane] = '{valid: 1'b1, wave: flight.id, ecc: ecc_of(flight.error[lane]),
                                 root: flight.root[lane]};
        end
        foreach (flight.wave.ops[i]) begin
          op = flight.wave.ops[i];
          if (op.valid && op.target == TGT_ROOT && op.op == MNT_READ) begin
            for (int lane = 0; lane < 2; lane++) begin
              drv_tap_root[lane] = '{valid: 1'b1, wave: flight.id, ecc: ECC_CLEAN,
                                     root: lane_root_read(op.family, op.addr)};
            end
          end
        end
      end
      if (k == OFF_OVF && flight.wave.ovf_probe.valid)
        flight.ovf_result = ovf_probe_search(flight.wave.ovf_probe, flight.id);
      if (k == OFF_ROOT || k == OFF_OVF) begin
        foreach (flight.wave.ops[i]) begin
          if (flight.wave.ops[i].target inside {TGT_ROOT, TGT_OVF})
            apply_op(flight.wave.ops[i], flight.dropped);
        end
      end

      // level memories
      for (int unsigned stage = 0; stage < CFG.stages; stage++) begin
        if (k != off_stage(stage)) continue;
        for (int lane = 0; lane < 2; lane++) begin
          probe = flight.wave.probe[lane];
          if (!flight.live[lane] || flight.error[lane] || !flight.root[lane].valid ||
              stage < flight.root[lane].stage ||
              !has_memory(
                  CFG, probe.family, stage
              )) begin
            continue;
          end
          // A sibling probe of a tree whose root is a leaf reads nothing.
          if (probe.sibling && stage == CFG.stages - 1 && stage == flight.root[lane].stage) continue;
          reads[lane][probe.family] = 1'b1;
          if (flight.ptr[lane] >= depth(CFG, probe.family, stage)) begin
            fail($sformatf(
                 "lane %0d probe reads node %0d/%0d outside the memory", lane, stage, flight.ptr[lane]
                 ));
            flight.root[lane].valid = 1'b0;
            continue;
          end
          node = lane_node_read(probe.family, stage, flight.ptr[lane]);
          flight.error[lane] = ecc_bad_node[lane].exists(
              node_index(probe.family, stage, flight.ptr[lane]));
          drv_tap_node[lane][probe.family][stage] = '{
              valid: 1'b1,
              wave: flight.id,
              ecc: ecc_of(flight.error[lane]),
              ptr: flight.ptr[lane],
              node: node
          };
          if (flight.error[lane]) continue;
          rank = node_rank(node, tree_addr(probe.family, probe.key), probe.code);
          if (rank > 0) begin
            flight.cand_valid[lane] = 1'b1;
            flight.cand[lane] = node.entries[rank-1].value;
          end
          flight.ptr[lane] = node.children[rank];
          // Above the leaves a sibling probe takes the neighbouring child,
          // the right one unless the ranked child is the last.
          if (probe.sibling && stage + 2 == CFG.stages) begin
            if (node.count == 0) flight.error[lane] = 1'b1;
            else if (rank < node.count) flight.ptr[lane] = node.children[rank+1];
            else flight.ptr[lane] = node.children[rank-1];
          end
        end
        foreach (flight.wave.ops[i]) begin
          op = flight.wave.ops[i];
          if (!op.valid || op.target != TGT_NODE || op.stage != stage) continue;
          if (reads[0][op.family] || reads[1][op.family]) begin
            fail($sformatf(
                 "op %0d on node memory %0d/%0d meets a probe read in the same slot",
                 i,
                 op.family,
                 stage
                 ));
          end
          if (op.op == MNT_READ && has_memory(CFG, op.family, stage) &&
              op.addr < depth(CFG, op.family, stage)) begin
            tap_node_both(op.family, stage, op.addr, flight.id);
          end
          apply_op(op, flight.dropped);
        end
      end

      // default table
      if (k == off_default(CFG)) begin
        for (int lane = 0; lane < 2; lane++) begin
          probe = flight.wave.probe[lane];
          if (!flight.live[lane]) continue;
          drv_tap_default[lane] = '{
              valid: 1'b1,
              wave: flight.id,
              ecc: ecc_of(ecc_bad_default[lane].exists(table_index(probe.family, probe.vrf))),
              dflt: lane_default_read(probe.family, probe.vrf)
          };
        end
        foreach (flight.wave.ops[i]) begin
          op = flight.wave.ops[i];
          if (!op.valid || op.target != TGT_DEFAULT) continue;
          if (op.op == MNT_READ) begin
            for (int lane = 0; lane < 2; lane++) begin
              drv_tap_default[lane] = '{valid: 1'b1, wave: flight.id, ecc: ECC_CLEAN,
                                        dflt: lane_default_read(op.family, op.addr)};
            end
          end
          apply_op(op, flight.dropped);
        end
      end

      if (k == OFF_OVF + OVF_CYCLES - 1 && flight.wave.ovf_probe.valid)
        drv_ovf_probe_rsp = flight.ovf_result;

      if (k == WAVE_END - 1) begin
        for (int lane = 0; lane < 2; lane++) begin
          // A sibling probe gives no answer.
          if (!flight.live[lane] || flight.wave.probe[lane].sibling) continue;
          drv_probe_rsp[lane] = '{
              valid: 1'b1,
              wave: flight.id,
              root_valid: flight.root[lane].valid,
              cand_valid: flight.cand_valid[lane],
              cand: flight.cand[lane],
              error: flight.error[lane]
          };
        end
        drv_wave_done = 1'b1;
        drv_wave_done_id = flight.id;
      end
    endfunction

    static function automatic void wave_finish(flight_t flight);
      hem_entry_t entries[$];
      int words[$];
      if (flight.scrub || !flight.writes) return;
      if (flight.cmd_serial != cmd_serial) return;
      if (cmd_kind == KIND_TREE) void'(walk_tree(cmd.family, cmd.vrf, 1'b0, entries, words));
      check_lookups(cmd.family, cmd.vrf, probe_keys, routes_old, routes_new,
                  $sformatf("after a write wave of %s %h/%0d", cmd.opcode == OP_DELETE ?
                            "delete" : "insert", cmd.prefix, cmd.len));
    endfunction

    static function automatic void lanes_step(logic [SLOT_W-1:0] slot, logic wave_ready,
                                       logic [WAVE_ID_W-1:0] wave_id, logic wave_valid,
                                       hem_wave_t wave, hem_vrf_use_t engine_vrf);
      bit accepted;
      flight_t flight;
      int engine_flights;
      logic [SLOT_W-1:0] next_slot;
      accepted = wave_ready && wave_valid;
      drv_wave_done = 1'b0;
      drv_wave_done_id = '0;
      drv_tap_root = '0;
      drv_tap_default = '0;
      drv_probe_rsp = '0;
      drv_ovf_probe_rsp = '0;
      clear_tap_nodes();

      if (offer_waiting && !wave_valid) fail("wave withdrawn before it was accepted");
      if (offer_waiting && wave_valid && wave != offer_held) fail("wave changed while offered");
      offer_waiting = wave_valid && !accepted;
      offer_held = wave;

      if (slot == 0) begin
        if (wave_id != bubble_id) fail($sformatf("bubble %0d driven as %0d", bubble_id, wave_id));
        foreach (flights[i]) begin
          if (flights[i].id == bubble_id) fail($sformatf("wave id %0d still in flight", bubble_id));
        end
        if (accepted) wave_accept(wave, wave_id, engine_vrf);
        else if (!wave_ready || random_below(100) < scrub_idle_pct) scrub_accept(wave_id);
        if (wave_ready && !accepted) cmd_idle_slots++;
        bubble_id++;
      end
      engine_flights = 0;
      foreach (flights[i]) if (!flights[i].scrub) engine_flights++;
      if (engine_flights > waves_in_flight_max) waves_in_flight_max = engine_flights;
      for (int i = 0; i < flights.size(); i++) begin
        flight = flights[i];
        wave_cycle(flight, int'(cycle - flight.start));
        flights[i] = flight;
      end
      while (flights.size() > 0 && cycle - flights[0].start >= longint'(WAVE_END)) begin
        flight = flights.pop_front();
        wave_finish(flight);
      end

      next_slot = slot == SLOT_W'(CFG.frame_len - 1) ? '0 : slot + 1'b1;
      drv_wave_ready = next_slot == 0 && random_below(100) >= scrub_pct;
      drv_wave_id = bubble_id;
    endfunction

  endclass

endpackage
