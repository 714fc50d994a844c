// Unit testbench of the tree update engine against per-VRF route lists.
// The models compare packed fields with int counters and indices, so zero
// extension and sign changes are intended, and records are passed whole
// where only some fields are read.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
// verilog_format: off
`pragma diagnostic ignore="-Wwidth-expand"
`pragma diagnostic ignore="-Wsign-conversion"
// verilog_format: on
// The cycle loop calls the models in a fixed order with blocking updates of
// their state.
/* verilator lint_off BLKSEQ */
module tb_tree_engine;
  import hem_pkg::*;
  import tb_tree_engine_ref_pkg::*;
  import tb_tree_engine_env_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3000;
  localparam int unsigned SCRUB_DEFAULT = 6;  // percent of frames kept by the scrubber
  localparam int unsigned SCRUB_LONG = 98;
  localparam int unsigned MAX_FAILS = 40;
  localparam int unsigned LATENCY_LIMIT = 100;
  localparam int unsigned RANDOM_COMMANDS = 500;
  localparam bit PROOF_SIZE = CFG.key_w4 < 32;  // the directed cases need 32-bit IPv4 keys
`ifdef TB_DEEP
  localparam bit DEEP = 1'b1;  // only the cascades through every level
`else
  localparam bit DEEP = 1'b0;
`endif
`ifdef TB_PARTIAL_SPLIT
  localparam bit PARTIAL_SPLIT = 1'b1;  // only the split delete stopped in its boundary pass
`else
  localparam bit PARTIAL_SPLIT = 1'b0;
`endif

  // Flags of a directed command
  localparam int unsigned FLAG_ONE_WAVE = 1;  // exactly one write wave, node and root
  localparam int unsigned FLAG_LATENCY = 2;  // completion within LATENCY_LIMIT of the grant
  localparam int unsigned FLAG_SAME_WORDS = 4;  // as many words linked after as before
  localparam int unsigned FLAG_TWO_PASS = 8;  // a delete that one removal pass cannot do
  localparam int unsigned FLAG_NO_WALK = 16;  // no walk request
  localparam int unsigned FLAG_NO_READ = 32;  // the leaf's sibling comes with the probe, no read wave
  localparam int unsigned FLAG_ECC = 64;  // status set by uncorrectable words, not the reference
  localparam int unsigned FLAG_WALK_ERROR = 128;  // first walk stops on an uncorrectable word
  localparam int unsigned FLAG_BAD_AFTER_WALK = 256;  // start leaf bad in both copies after the walk
  localparam int unsigned FLAG_SIBLING_READ = 512;  // the leaf's sibling read in a wave
  localparam int ROOT_ANY = -1;
  localparam int ROOT_NONE = -2;  // root entry invalid after the command
  localparam logic [63:0] V6_BASE = 64'h2001_0db8_0000_0000;

  // DUT PORTS
  logic                                                  clk;
  logic                                                  rst_n;
  logic               [ SLOT_W-1:0]                      slot;
  logic                                                  grant_valid;
  logic                                                  grant_ready;
  hem_grant_t                                            grant;
  logic                                                  step_valid;
  hem_step_t                                             step;
  logic                                                  cpl_valid;
  logic                                                  cpl_ready;
  hem_cpl_req_t                                          cpl;
  hem_map_req_t                                          part_query;
  hem_map_rsp_t                                          part_answer;
  hem_route_delta_t                                      route_delta;
  hem_vrf_use_t                                          engine_vrf;
  logic                                                  adm_valid;
  hem_adm_req_t                                          adm;
  logic                                                  adm_done;
  hem_adm_rsp_t                                          adm_rsp;
  logic                                                  adm_release;
  logic                                                  pop_valid;
  logic               [CLASS_W-1:0]                      pop_class;
  logic                                                  pop_done;
  logic               [  PTR_W-1:0]                      pop_ptr;
  logic                                                  free_valid;
  logic                                                  free_ready;
  hem_free_t                                             free;
  logic                                                  wave_valid;
  logic                                                  wave_ready;
  logic               [WAVE_ID_W-1:0]                    wave_id;
  hem_wave_t                                             wave;
  logic                                                  wave_done;
  logic               [WAVE_ID_W-1:0]                    wave_done_id;
  hem_tap_root_t      [        1:0]                      tap_root;
  hem_tap_default_t   [        1:0]                      tap_default;
  hem_tap_node_t      [        1:0][1:0][MAX_STAGES-1:0] tap_node;
  hem_probe_rsp_t     [        1:0]                      probe_rsp;
  hem_ovf_probe_rsp_t                                    ovf_probe_rsp;
  logic                                                  walk_valid;
  logic                                                  walk_ready;
  hem_walk_req_t                                         walk_req;
  logic                                                  walk_done;
  hem_walk_rsp_t                                         walk_rsp;
  hem_vrf_use_t                                          fault;
  hem_ecc_event_t     [        1:0]                      ecc_event;
  int unsigned                                           ecc_events_seen = 0;  // engine's events
  int unsigned                                           ecc_faults = 0;

  // The lanes register root and node words once more after their
  // correction, so those taps follow the read by two cycles.
  hem_tap_root_t      [          1:0]                      tap_root_read;
  hem_tap_node_t      [          1:0][1:0][MAX_STAGES-1:0] tap_node_read;

  hem_tree_engine #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .wave_valid_o   (wave_valid),
      .wave_soon_o    (),
      .wave_ready_i   (wave_ready),
      .wave_id_i      (wave_id),
      .wave_o         (wave),
      .wave_done_i    (wave_done),
      .wave_done_id_i (wave_done_id),
      .tap_root_i     (tap_root),
      .tap_default_i  (tap_default),
      .tap_node_i     (tap_node),
      .probe_rsp_i    (probe_rsp),
      .ovf_probe_rsp_i(ovf_probe_rsp),
      .walk_valid_o   (walk_valid),
      .walk_ready_i   (walk_ready),
      .walk_o         (walk_req),
      .walk_done_i    (walk_done),
      .walk_rsp_i     (walk_rsp),
      .fault_o        (fault),
      .ecc_event_o    (ecc_event)
  );

  // ACTIONS
  typedef enum int {
    ACT_CMD,
    ACT_RANDOM,
    ACT_PRELOAD,
    ACT_OVF_FILL,
    ACT_OVF_DRAIN,
    ACT_IDLE,
    ACT_SETTINGS,
    ACT_PARK,
    ACT_UNPARK,
    ACT_CAP,
    ACT_UNCAP,
    ACT_UNLOAD,
    ACT_ECC,
    ACT_LONG_STEPS
  } action_e;

  typedef struct {
    action_e  kind;
    hem_cmd_t cmd;
    int       partition;  // -1 for the VRF's own partition
    int       wanted;     // -1 for the reference's answer
    int       flags;
    int       value;
    int       root_after;  // stage of the root after the command, or ROOT_ANY, ROOT_NONE
    string    label;
  } action_t;

  action_t actions[$];
  logic [COOKIE_W-1:0] cookie_next = 64'h0;

  function automatic logic [KEY_W-1:0] v4(int unsigned a, int unsigned b, int unsigned c,
                                          int unsigned d);
    return KEY_W'({a[7:0], b[7:0], c[7:0], d[7:0]});
  endfunction

  function automatic logic [KEY_W-1:0] v6(logic [63:0] high, logic [63:0] low);
    return {high, low};
  endfunction

  function automatic hem_cmd_t make_cmd(logic [3:0] opcode, logic family, int unsigned vrf,
                                        logic [KEY_W-1:0] prefix, int unsigned len,
                                        int unsigned next_hop);
    hem_cmd_t command;
    command = '0;
    command.opcode = hem_opcode_e'(opcode);
    command.family = family;
    command.vrf = VRF_W'(vrf);
    command.prefix = prefix;
    command.len = LEN_W'(len);
    command.next_hop = NH_W'(next_hop);
    cookie_next++;
    command.cookie = {random64() & 64'hffff_0000_0000_0000} | cookie_next;
    return command;
  endfunction

  function automatic void add_cmd(string label, logic [3:0] opcode, logic family, int unsigned vrf,
                                  logic [KEY_W-1:0] prefix, int unsigned len, int unsigned next_hop,
                                  int wanted = -1, int flags = 0, int partition = -1,
                                  int root_after = ROOT_ANY);
    action_t action;
    action.root_after = root_after;
    action.kind = ACT_CMD;
    action.cmd = make_cmd(opcode, family, vrf, prefix, len, next_hop);
    action.partition = partition;
    action.wanted = wanted;
    action.flags = flags;
    action.value = 0;
    action.label = label;
    actions.push_back(action);
  endfunction

  function automatic void add_action(action_e kind, int value, string label);
    action_t action;
    action.kind = kind;
    action.root_after = ROOT_ANY;
    action.cmd = '0;
    action.partition = -1;
    action.wanted = -1;
    action.flags = 0;
    action.value = value;
    action.label = label;
    actions.push_back(action);
  endfunction

  // DIRECTED CASES
  localparam logic [3:0] INS = OP_INSERT;
  localparam logic [3:0] DEL = OP_DELETE;

  function automatic void directed_cases();
    // first insert into an empty VRF, then a leaf with room, replace, delete
    add_cmd("first insert", INS, FAM_V4, 1, v4(10, 0, 0, 0), 8, 'h100, ST_SUCCESS, FLAG_ONE_WAVE);
    add_cmd("leaf with room", INS, FAM_V4, 1, v4(10, 1, 0, 0), 16, 'h101, ST_SUCCESS, FLAG_LATENCY);
    add_cmd("leaf with room", INS, FAM_V4, 1, v4(10, 1, 2, 0), 24, 'h102, ST_SUCCESS, FLAG_LATENCY);
    add_cmd("replace", INS, FAM_V4, 1, v4(10, 1, 0, 0), 16, 'h1a1, ST_SUCCESS);
    add_cmd("replace covering", INS, FAM_V4, 1, v4(10, 0, 0, 0), 8, 'h1a0, ST_SUCCESS);
    add_cmd("prefix bits below length", INS, FAM_V4, 1, v4(10, 1, 2, 77), 24, 'h1a2, ST_SUCCESS);
    add_cmd("delete inner", DEL, FAM_V4, 1, v4(10, 1, 0, 0), 16, 0, ST_SUCCESS);
    add_cmd("delete not found", DEL, FAM_V4, 1, v4(10, 1, 0, 0), 16, 0, ST_NOT_FOUND);
    add_cmd("delete not found", DEL, FAM_V4, 1, v4(10, 1, 2, 0), 23, 0, ST_NOT_FOUND);
    add_cmd("delete not found", DEL, FAM_V4, 40, v4(10, 0, 0, 0), 8, 0, ST_NOT_FOUND);

    // nested routes sharing one start, mixed order
    add_cmd("shared start", INS, FAM_V4, 2, v4(20, 0, 0, 0), 16, 'h201, ST_SUCCESS);
    add_cmd("shared start", INS, FAM_V4, 2, v4(20, 0, 0, 0), 8, 'h202, ST_SUCCESS);
    add_cmd("shared start", INS, FAM_V4, 2, v4(20, 0, 0, 0), 24, 'h203, ST_SUCCESS);
    add_cmd("shared start", INS, FAM_V4, 2, v4(20, 0, 0, 0), 12, 'h204, ST_SUCCESS);
    add_cmd("shared start", INS, FAM_V4, 2, v4(20, 0, 0, 0), 32, 'h205, ST_SUCCESS);
    add_cmd("shared start", DEL, FAM_V4, 2, v4(20, 0, 0, 0), 16, 0, ST_SUCCESS);
    add_cmd("shared start", INS, FAM_V4, 2, v4(20, 0, 0, 0), 16, 'h206, ST_SUCCESS);
    add_cmd("shared start", DEL, FAM_V4, 2, v4(20, 0, 0, 0), 8, 0, ST_SUCCESS);
    add_cmd("shared start", DEL, FAM_V4, 2, v4(20, 0, 0, 0), 32, 0, ST_SUCCESS);
    add_cmd("shared start", INS, FAM_V4, 2, v4(20, 0, 0, 0), 8, 'h207, ST_SUCCESS);
    add_cmd("shared start", INS, FAM_V4, 2, v4(20, 0, 0, 0), 12, 'h208, ST_SUCCESS);
    add_cmd("shared start", DEL, FAM_V4, 2, v4(20, 0, 0, 0), 24, 0, ST_SUCCESS);
    add_cmd("shared start", DEL, FAM_V4, 2, v4(20, 0, 0, 0), 12, 0, ST_SUCCESS);
    add_cmd("shared start", DEL, FAM_V4, 2, v4(20, 0, 0, 0), 16, 0, ST_SUCCESS);
    add_cmd("shared start", DEL, FAM_V4, 2, v4(20, 0, 0, 0), 8, 0, ST_SUCCESS);

    // adjacent routes: one's end plus one is the next one's start
    add_cmd("adjacent", INS, FAM_V4, 3, v4(30, 0, 0, 0), 16, 'h301, ST_SUCCESS);
    add_cmd("adjacent", INS, FAM_V4, 3, v4(30, 1, 0, 0), 16, 'h302, ST_SUCCESS);
    add_cmd("adjacent", INS, FAM_V4, 3, v4(30, 0, 0, 0), 15, 'h303, ST_SUCCESS);
    add_cmd("adjacent", INS, FAM_V4, 3, v4(30, 2, 0, 0), 16, 'h304, ST_SUCCESS);
    add_cmd("adjacent", INS, FAM_V4, 3, v4(30, 1, 255, 255), 32, 'h305, ST_SUCCESS);
    add_cmd("adjacent", DEL, FAM_V4, 3, v4(30, 1, 0, 0), 16, 0, ST_SUCCESS);
    add_cmd("adjacent", DEL, FAM_V4, 3, v4(30, 0, 0, 0), 15, 0, ST_SUCCESS);
    add_cmd("adjacent", DEL, FAM_V4, 3, v4(30, 1, 255, 255), 32, 0, ST_SUCCESS);
    add_cmd("adjacent", DEL, FAM_V4, 3, v4(30, 2, 0, 0), 16, 0, ST_SUCCESS);
    add_cmd("adjacent", DEL, FAM_V4, 3, v4(30, 0, 0, 0), 16, 0, ST_SUCCESS);

    // a start entry that shares its address with another route's boundary
    add_cmd("shared address", INS, FAM_V4, 3, v4(10, 3, 0, 0), 16, 'h311, ST_SUCCESS);
    add_cmd("shared address", INS, FAM_V4, 3, v4(10, 4, 0, 0), 16, 'h312, ST_SUCCESS);
    add_cmd("shared address", DEL, FAM_V4, 3, v4(10, 4, 0, 0), 16, 0, ST_SUCCESS);
    add_cmd("shared address", INS, FAM_V4, 3, v4(10, 4, 0, 0), 16, 'h313, ST_SUCCESS);
    add_cmd("shared address", DEL, FAM_V4, 3, v4(10, 3, 0, 0), 16, 0, ST_SUCCESS);
    add_cmd("shared address", DEL, FAM_V4, 3, v4(10, 4, 0, 0), 16, 0, ST_SUCCESS);
    add_cmd("shared address", INS, FAM_V6, 3, v6(64'h2003_0000_0000_0000, 0), 16, 'h321, ST_SUCCESS);
    add_cmd("shared address", INS, FAM_V6, 3, v6(64'h2004_0000_0000_0000, 0), 16, 'h322, ST_SUCCESS);
    add_cmd("shared address", DEL, FAM_V6, 3, v6(64'h2004_0000_0000_0000, 0), 16, 0, ST_SUCCESS);
    add_cmd("shared address", DEL, FAM_V6, 3, v6(64'h2003_0000_0000_0000, 0), 16, 0, ST_SUCCESS);
    add_cmd("shared address", INS, FAM_V6, 3, v6(64'h2004_0000_0000_0000, 0), 16, 'h323, ST_SUCCESS);
    add_cmd("shared address", INS, FAM_V6, 3, v6(64'h2003_0000_0000_0000, 0), 16, 'h324, ST_SUCCESS);
    add_cmd("shared address", DEL, FAM_V6, 3, v6(64'h2004_0000_0000_0000, 0), 16, 0, ST_SUCCESS);
    add_cmd("shared address", DEL, FAM_V6, 3, v6(64'h2003_0000_0000_0000, 0), 16, 0, ST_SUCCESS);
    add_cmd("shared address", INS, FAM_V4, 3, v4(10, 4, 0, 0), 16, 'h314, ST_SUCCESS);
    add_cmd("shared address", INS, FAM_V4, 3, v4(10, 3, 0, 0), 16, 'h315, ST_SUCCESS);
    add_cmd("shared address", DEL, FAM_V4, 3, v4(10, 4, 0, 0), 16, 0, ST_SUCCESS);
    add_cmd("shared address", DEL, FAM_V4, 3, v4(10, 3, 0, 0), 16, 0, ST_SUCCESS);

    // routes ending at the all-ones address carry no boundary
    add_cmd("all ones", INS, FAM_V4, 5, v4(255, 255, 255, 0), 24, 'h501, ST_SUCCESS);
    add_cmd("all ones", INS, FAM_V4, 5, v4(255, 0, 0, 0), 8, 'h502, ST_SUCCESS);
    add_cmd("all ones", INS, FAM_V4, 5, v4(255, 255, 255, 255), 32, 'h503, ST_SUCCESS);
    add_cmd("all ones", INS, FAM_V4, 5, v4(128, 0, 0, 0), 1, 'h504, ST_SUCCESS);
    add_cmd("all ones", INS, FAM_V4, 5, v4(0, 0, 0, 0), 1, 'h505, ST_SUCCESS);
    add_cmd("all ones", INS, FAM_V4, 5, v4(128, 0, 0, 0), 1, 'h506, ST_SUCCESS);
    add_cmd("all ones", DEL, FAM_V4, 5, v4(255, 0, 0, 0), 8, 0, ST_SUCCESS);
    add_cmd("all ones", DEL, FAM_V4, 5, v4(255, 255, 255, 255), 32, 0, ST_SUCCESS);
    add_cmd("all ones", DEL, FAM_V4, 5, v4(128, 0, 0, 0), 1, 0, ST_SUCCESS);
    add_cmd("all ones", DEL, FAM_V4, 5, v4(0, 0, 0, 0), 1, 0, ST_SUCCESS);
    add_cmd("all ones", DEL, FAM_V4, 5, v4(255, 255, 255, 0), 24, 0, ST_SUCCESS);

    // host routes and /64
    add_cmd("/32", INS, FAM_V4, 6, v4(40, 1, 2, 3), 32, 'h601, ST_SUCCESS);
    add_cmd("/32", INS, FAM_V4, 6, v4(40, 1, 2, 4), 32, 'h602, ST_SUCCESS);
    add_cmd("/32", INS, FAM_V4, 6, v4(40, 1, 2, 0), 29, 'h603, ST_SUCCESS);
    add_cmd("/32", DEL, FAM_V4, 6, v4(40, 1, 2, 3), 32, 0, ST_SUCCESS);
    add_cmd("/64", INS, FAM_V6, 6, v6(64'h2001_0db8_0000_0001, 0), 64, 'h611, ST_SUCCESS);
    add_cmd("/64", INS, FAM_V6, 6, v6(64'h2001_0db8_0000_0002, 0), 64, 'h612, ST_SUCCESS);
    add_cmd("/64", INS, FAM_V6, 6, v6(64'h2001_0db8_0000_0000, 0), 32, 'h613, ST_SUCCESS);
    add_cmd("/64", INS, FAM_V6, 6, v6(64'hffff_ffff_ffff_ffff, 0), 64, 'h614, ST_SUCCESS);
    add_cmd("/64", DEL, FAM_V6, 6, v6(64'h2001_0db8_0000_0001, 0), 64, 0, ST_SUCCESS);
    add_cmd("/64", DEL, FAM_V6, 6, v6(64'hffff_ffff_ffff_ffff, 0), 64, 0, ST_SUCCESS);
    add_cmd("/64", INS, FAM_V6, 6, v6(64'h8000_0000_0000_0000, 0), 1, 'h615, ST_SUCCESS);
    add_cmd("/64", INS, FAM_V6, 6, v6(64'h2001_0db8_0000_0000, 0), 48, 'h616, ST_SUCCESS);

    // overflow routes, competing with tree routes of the same VRF
    add_cmd("overflow", INS, FAM_V6, 7, v6(64'h2001_0db8_0000_0001, 0), 48, 'h700, ST_SUCCESS);
    add_cmd("overflow", INS, FAM_V6, 7, v6(64'h2001_0db8_0000_0001, 64'h8000_0000_0000_0000), 65,
            'h701, ST_SUCCESS);
    add_cmd("overflow", INS, FAM_V6, 7, v6(64'h2001_0db8_0000_0001, 64'h8000_0000_0000_0000), 96,
            'h702, ST_SUCCESS);
    add_cmd("overflow", INS, FAM_V6, 7, v6(64'h2001_0db8_0000_0001, 64'h8000_0000_1234_5678), 128,
            'h703, ST_SUCCESS);
    add_cmd("overflow replace", INS, FAM_V6, 7, v6(64'h2001_0db8_0000_0001, 64'h8000_0000_ffff_ffff
            ), 96, 'h7a2, ST_SUCCESS);
    add_cmd("overflow", INS, FAM_V6, 8, v6(64'h2001_0db8_0000_0001, 64'h8000_0000_0000_0000), 96,
            'h704, ST_SUCCESS);
    add_cmd("overflow delete", DEL, FAM_V6, 7, v6(64'h2001_0db8_0000_0001, 64'h8000_0000_1234_5678),
            128, 0, ST_SUCCESS);
    add_cmd("overflow not found", DEL, FAM_V6, 7, v6(
            64'h2001_0db8_0000_0001, 64'h8000_0000_1234_5678), 128, 0, ST_NOT_FOUND);
    add_cmd("overflow not found", DEL, FAM_V6, 7, v6(
            64'h2001_0db8_0000_0001, 64'h8000_0000_0000_0000), 100, 0, ST_NOT_FOUND);
    add_cmd("overflow delete", DEL, FAM_V6, 7, v6(64'h2001_0db8_0000_0001, 64'h8000_0000_0000_0000),
            65, 0, ST_SUCCESS);

    // default routes
    add_cmd("default", INS, FAM_V4, 8, v4(1, 2, 3, 4), 0, 'h801, ST_SUCCESS);
    add_cmd("default", INS, FAM_V4, 8, v4(0, 0, 0, 0), 0, 'h802, ST_SUCCESS);
    add_cmd("default", INS, FAM_V4, 8, v4(10, 0, 0, 0), 8, 'h803, ST_SUCCESS);
    add_cmd("default", DEL, FAM_V4, 8, v4(0, 0, 0, 0), 0, 0, ST_SUCCESS);
    add_cmd("default", DEL, FAM_V4, 8, v4(0, 0, 0, 0), 0, 0, ST_NOT_FOUND);
    add_cmd("default", INS, FAM_V6, 8, v6(0, 0), 0, 'h811, ST_SUCCESS);
    add_cmd("default", INS, FAM_V6, 8, v6(0, 0), 0, 'h812, ST_SUCCESS);
    add_cmd("default", DEL, FAM_V6, 8, v6(0, 0), 0, 0, ST_SUCCESS);
    add_cmd("default", DEL, FAM_V6, 8, v6(0, 0), 0, 0, ST_NOT_FOUND);

    // refused commands
    add_cmd("bad opcode", 4'd0, FAM_V4, 1, v4(10, 9, 0, 0), 16, 'h900, ST_BAD_CMD);
    add_cmd("bad opcode", 4'd3, FAM_V4, 1, v4(10, 9, 0, 0), 16, 'h900, ST_BAD_CMD);
    add_cmd("bad opcode", 4'd15, FAM_V6, 1, v6(64'h2001, 0), 16, 'h900, ST_BAD_CMD);
    add_cmd("bad length", INS, FAM_V4, 1, v4(10, 9, 0, 0), 33, 'h900, ST_BAD_CMD);
    add_cmd("bad length", DEL, FAM_V4, 1, v4(10, 0, 0, 0), 40, 0, ST_BAD_CMD);
    add_cmd("bad length", INS, FAM_V6, 1, v6(64'h2001, 0), 129, 'h900, ST_BAD_CMD);
    add_cmd("bad length", INS, FAM_V6, 1, v6(64'h2001, 0), 255, 'h900, ST_BAD_CMD);
    add_cmd("bad vrf", INS, FAM_V4, CFG.vrfs, v4(10, 9, 0, 0), 16, 'h900, ST_BAD_CMD);
    add_cmd("bad vrf", INS, FAM_V4, (1 << VRF_W) - 1, v4(10, 9, 0, 0), 16, 'h900, ST_BAD_CMD);
    add_cmd("foreign partition", INS, FAM_V4, 1, v4(10, 9, 0, 0), 16, 'h900, ST_BAD_CMD, 0,
            (1 + 1) % CFG.partitions);
    add_cmd("foreign partition", DEL, FAM_V4, 1, v4(10, 0, 0, 0), 8, 0, ST_BAD_CMD, 0,
            (1 + 3) % CFG.partitions);
    add_cmd("foreign partition", INS, FAM_V6, 2, v6(0, 0), 0, 'h900, ST_BAD_CMD, 0,
            (2 + 1) % CFG.partitions);

    // a delete that empties the root leaf frees it
    add_cmd("empty the root", INS, FAM_V4, 9, v4(90, 0, 0, 0), 8, 'h901, ST_SUCCESS);
    add_cmd("empty the root", DEL, FAM_V4, 9, v4(90, 0, 0, 0), 8, 0, ST_SUCCESS, 0, -1, ROOT_NONE);
    add_cmd("empty the root", INS, FAM_V4, 9, v4(255, 255, 0, 0), 16, 'h902, ST_SUCCESS);
    add_cmd("empty the root", DEL, FAM_V4, 9, v4(255, 255, 0, 0), 16, 0, ST_SUCCESS);
    add_cmd("empty the root", INS, FAM_V6, 9, v6(64'h2001_0db8_0000_0000, 0), 32, 'h903,
            ST_SUCCESS);
    add_cmd("empty the root", DEL, FAM_V6, 9, v6(64'h2001_0db8_0000_0000, 0), 32, 0, ST_SUCCESS, 0,
            -1, ROOT_NONE);

    // the leaf class down to its maintenance reserve
    add_action(ACT_PARK, class_of(FAM_V4, LEAF_STAGE), "reserve");
    add_cmd("reserve", INS, FAM_V4, 9, v4(90, 0, 0, 0), 8, 'h904, ST_NO_SPACE);
    add_cmd("reserve", INS, FAM_V4, 1, v4(10, 1, 3, 0), 24, 'h905, ST_SUCCESS);
    add_cmd("reserve", INS, FAM_V6, 9, v6(64'h2001_0db8_0000_0000, 0), 32, 'h906, ST_SUCCESS);
    add_action(ACT_UNPARK, 0, "reserve");
    add_cmd("reserve", INS, FAM_V4, 9, v4(90, 0, 0, 0), 8, 'h907, ST_SUCCESS);

    // a full leaf needs a split, which this release refuses
    for (int i = 0; i < 7; i++) begin
      add_cmd("fill a leaf", INS, FAM_V4, 10, v4(100, 0, 2 * i, 0), 24, 'ha00 + i, ST_SUCCESS);
    end
    add_cmd("fill a leaf", INS, FAM_V4, 10, v4(100, 0, 0, 128), 25, 'ha10, ST_SUCCESS);
    add_action(ACT_CAP, 10 % CFG.partitions, "cap in a split");
    add_cmd("cap in a split", INS, FAM_V4, 10, v4(100, 0, 1, 0), 24, 'ha11, ST_CAP_EXCEEDED);
    add_cmd("cap in a split", INS, FAM_V4, 10, v4(100, 0, 0, 0), 24, 'ha12, ST_SUCCESS);
    add_action(ACT_UNCAP, 10 % CFG.partitions, "cap in a split");
    add_cmd("leaf split", INS, FAM_V4, 10, v4(100, 0, 1, 0), 24, 'ha11, ST_SUCCESS, 0, -1,
            LEAF_STAGE - 1);
    add_cmd("leaf split", INS, FAM_V4, 10, v4(100, 0, 0, 0), 16, 'ha12);
    add_cmd("leaf split", INS, FAM_V4, 10, v4(100, 0, 0, 0), 24, 'ha13, ST_SUCCESS);
    add_cmd("leaf split", DEL, FAM_V4, 10, v4(100, 0, 0, 128), 25, 0, ST_SUCCESS);
    add_cmd("leaf split", INS, FAM_V4, 10, v4(100, 0, 0, 0), 16, 'ha14);
    add_cmd("leaf split", INS, FAM_V4, 10, v4(100, 0, 12, 128), 25, 'ha15, ST_SUCCESS);
    add_cmd("leaf split", INS, FAM_V4, 10, v4(100, 0, 14, 0), 23, 'ha16);
    for (int i = 0; i < 12; i++) begin
      add_cmd("leaf splits", INS, FAM_V4, 10, v4(100, 1, 2 * i, 0), 24, 'ha30 + i, ST_SUCCESS);
    end
    for (int i = 0; i < 12; i++) begin
      add_cmd("merges", DEL, FAM_V4, 10, v4(100, 1, 2 * i, 0), 24, 0);
    end
    for (int i = 0; i < 3; i++) begin
      add_cmd("fill a leaf", INS, FAM_V6, 10, v6(64'h2001_0db8_0000_0000 + 2 * i, 0), 64, 'ha20 + i,
              ST_SUCCESS);
    end
    add_cmd("fill a leaf", INS, FAM_V6, 10, v6(64'hffff_0000_0000_0000, 0), 16, 'ha23, ST_SUCCESS);
    add_cmd("leaf split", INS, FAM_V6, 10, v6(64'h2001_0db8_0000_0010, 0), 64, 'ha24, ST_SUCCESS,
            0, -1, LEAF_STAGE - 1);
    add_cmd("leaf split", INS, FAM_V6, 10, v6(64'h2001_0db8_0000_0000, 0), 64, 'ha25, ST_SUCCESS);
    for (int i = 0; i < 40; i++) begin
      add_cmd("parent split v6", INS, FAM_V6, 10, v6(64'h2001_0db8_0001_0000 + 2 * i, 0), 64,
              'ha40 + i, ST_SUCCESS);
    end
    add_action(ACT_PARK, class_of(FAM_V6, LEAF_STAGE), "merges on the reserve");
    for (int i = 0; i < 40; i++) begin
      add_cmd("merge cascade v6", DEL, FAM_V6, 10, v6(64'h2001_0db8_0001_0000 + 2 * i, 0), 64, 0);
    end
    add_action(ACT_UNPARK, 0, "merges on the reserve");

    // R6 at full fan-out: the start and end+1 land in two full leaves under a
    // nearly full root, with the separator between them inside the route.
    // The boundary splits its leaf and fills the root, and the start entry
    // splits the other leaf and the root, all in one command.
    add_action(ACT_PRELOAD, 1, "R6 analogue");
    add_cmd("R6 analogue", INS, FAM_V4, 11, v4(60, 0, 38, 0), 23, 'hb01, ST_SUCCESS, 0, -1,
            LEAF_STAGE - 2);
    add_cmd("R6 analogue", INS, FAM_V4, 11, v4(60, 0, 38, 0), 22, 'hb02);

    // inserts into the leaves the split left
    add_cmd("root split", INS, FAM_V4, 11, v4(60, 0, 30, 128), 25, 'hb08, ST_SUCCESS);
    add_cmd("root split", INS, FAM_V4, 11, v4(60, 0, 46, 128), 25, 'hb09, ST_SUCCESS);
    add_cmd("two levels", INS, FAM_V4, 11, v4(60, 0, 58, 128), 25, 'hb03, ST_SUCCESS);
    add_cmd("two levels", INS, FAM_V4, 11, v4(60, 0, 60, 0), 22, 'hb04);
    add_cmd("two levels", DEL, FAM_V4, 11, v4(60, 0, 58, 128), 25, 0, ST_SUCCESS);
    add_cmd("two levels", DEL, FAM_V4, 11, v4(60, 0, 56, 0), 24, 0);
    add_cmd("two levels", INS, FAM_V4, 11, v4(60, 0, 69, 0), 24, 'hb05, ST_SUCCESS);
    add_cmd("two levels", INS, FAM_V4, 11, v4(60, 0, 69, 0), 24, 'hb06, ST_SUCCESS);
    add_cmd("two levels", INS, FAM_V4, 11, v4(60, 0, 66, 0), 24, 'hb07, ST_SUCCESS);
    add_cmd("two levels", DEL, FAM_V4, 11, v4(60, 0, 69, 0), 24, 0, ST_SUCCESS);
    add_cmd("two levels", DEL, FAM_V4, 11, v4(60, 0, 69, 0), 24, 0, ST_NOT_FOUND);
    add_cmd("two levels", DEL, FAM_V4, 11, v4(60, 0, 39, 0), 24, 0, ST_NOT_FOUND);
    add_cmd("two levels", DEL, FAM_V4, 11, v4(60, 0, 38, 0), 24, 0);
    add_action(ACT_PRELOAD, 2, "two levels v6");
    add_cmd("two levels v6", INS, FAM_V6, 12, v6(64'h2001_0db8_0000_0002, 0), 63, 'hc01);
    add_cmd("two levels v6", INS, FAM_V6, 12, v6(64'h2001_0db8_0000_0005, 0), 64, 'hc02);
    add_cmd("two levels v6", DEL, FAM_V6, 12, v6(64'h2001_0db8_0000_0006, 0), 64, 0);
    add_cmd("two levels v6", DEL, FAM_V6, 12, v6(64'h2001_0db8_0000_0000, 0), 64, 0);
    add_cmd("two levels v6", INS, FAM_V6, 12, v6(64'h2001_0db8_0000_0000, 0), 16, 'hc03);

    structural_cases();

    // overflow table full
    add_action(ACT_OVF_FILL, 0, "overflow full");
    add_cmd("overflow full", INS, FAM_V6, 30, v6(64'h2001_0db8_ffff_ffff, 64'h1), 128, 'hd01,
            ST_OVF_FULL);
    add_cmd("overflow full", INS, FAM_V6, 31, v6(64'h2001_0db8_ffff_ffff, 64'h2), 100, 'hd02,
            ST_OVF_FULL);
    add_cmd("overflow full", DEL, FAM_V6, 7, v6(64'h2001_0db8_0000_0001, 64'h8000_0000_0000_0000),
            96, 0, ST_SUCCESS);
    add_action(ACT_IDLE, 2 * FREE_DELAY, "overflow full");
    add_cmd("overflow full", INS, FAM_V6, 30, v6(64'h2001_0db8_ffff_ffff, 64'h1), 128, 'hd03,
            ST_SUCCESS);
    add_cmd("overflow full", INS, FAM_V6, 30, v6(64'h2001_0db8_ffff_ffff, 64'h1), 128, 'hd04,
            ST_SUCCESS);
    add_cmd("overflow full", INS, FAM_V6, 30, v6(64'h2001_0db8_ffff_ffff, 64'h3), 128, 'hd05,
            ST_OVF_FULL);
    add_action(ACT_OVF_DRAIN, 0, "overflow drain");
  endfunction

  // Trees built straight into the memories: full paths that split up to the
  // root, minimum trees whose merges reach the root, and siblings to borrow
  // from. The large ones are taken out again before the random phase.
  function automatic void structural_cases();
    add_action(ACT_PRELOAD, 4, "split cascade v4");
    add_cmd("split cascade v4", INS, FAM_V4, 40, v4(10, 200, 0, 0), 16, 'he01, ST_SUCCESS, 0, -1,
            LEAF_STAGE - 4);
    add_cmd("split cascade v4", INS, FAM_V4, 40, v4(10, 200, 1, 0), 24, 'he02, ST_SUCCESS);
    add_cmd("split cascade v4", DEL, FAM_V4, 40, v4(10, 200, 0, 0), 16, 0, ST_SUCCESS);
    add_cmd("split cascade v4", DEL, FAM_V4, 40, v4(10, 200, 1, 0), 24, 0, ST_SUCCESS);
    add_action(ACT_UNLOAD, 40, "split cascade v4");

    add_action(ACT_PRELOAD, 5, "split cascade v6");
    add_cmd("split cascade v6", INS, FAM_V6, 41, v6(64'h2001_0db8_ffff_0000, 0), 48, 'he11,
            ST_SUCCESS, 0, -1, LEAF_STAGE - 5);
    add_cmd("split cascade v6", DEL, FAM_V6, 41, v6(64'h2001_0db8_ffff_0000, 0), 48, 0, ST_SUCCESS);
    add_action(ACT_UNLOAD, 1000 + 41, "split cascade v6");

    add_action(ACT_PRELOAD, 6, "merge cascade v4");
    add_cmd("merge cascade v4", DEL, FAM_V4, 42, v4(10, 0, 0, 0), 32, 0, ST_SUCCESS, 0, -1,
            LEAF_STAGE - 3);
    add_cmd("merge cascade v4", INS, FAM_V4, 42, v4(10, 0, 0, 0), 32, 'he21, ST_SUCCESS);
    add_action(ACT_UNLOAD, 42, "merge cascade v4");

    add_action(ACT_PRELOAD, 7, "merge cascade v6");
    add_cmd("merge cascade v6", DEL, FAM_V6, 43, v6(64'h2001_0db8_0000_0000, 0), 64, 0, ST_SUCCESS,
            0, -1, LEAF_STAGE - 4);
    add_action(ACT_UNLOAD, 1000 + 43, "merge cascade v6");

    // borrows: the leaf at an edge loses two entries next to a full sibling
    add_action(ACT_PRELOAD, 8, "borrow from the right");
    add_cmd("borrow from the right", DEL, FAM_V6, 44, v6(64'h2001_0db8_0000_0000, 0), 64, 0,
            ST_SUCCESS, FLAG_SAME_WORDS | FLAG_NO_READ, -1, LEAF_STAGE - 1);
    add_action(ACT_PRELOAD, 9, "borrow from the left");
    add_cmd("borrow from the left", DEL, FAM_V6, 45, v6(64'h2001_0db8_0000_000c, 0), 64, 0,
            ST_SUCCESS, FLAG_SAME_WORDS | FLAG_NO_READ, -1, LEAF_STAGE - 1);
    add_action(ACT_PRELOAD, 10, "borrow from the right");
    add_cmd("borrow from the right", DEL, FAM_V4, 46, v4(10, 0, 0, 0), 32, 0, ST_SUCCESS,
            FLAG_SAME_WORDS | FLAG_NO_READ, -1, LEAF_STAGE - 1);
    add_action(ACT_PRELOAD, 11, "borrow from the left");
    add_cmd("borrow from the left", DEL, FAM_V4, 47, v4(10, 0, 0, 26), 32, 0, ST_SUCCESS,
            FLAG_SAME_WORDS | FLAG_NO_READ, -1, LEAF_STAGE - 1);

    // two borrows back to back with the leaf class at its reserve, so both
    // take their shadow words from it
    add_action(ACT_PRELOAD, 24, "borrows on the reserve");
    add_action(ACT_PRELOAD, 25, "borrows on the reserve");
    add_action(ACT_PARK, class_of(FAM_V6, LEAF_STAGE), "borrows on the reserve");
    add_cmd("borrows on the reserve", DEL, FAM_V6, 56, v6(V6_BASE, 0), 64, 0, ST_SUCCESS,
            FLAG_SAME_WORDS);
    add_cmd("borrows on the reserve", DEL, FAM_V6, 57, v6(V6_BASE, 0), 64, 0, ST_SUCCESS,
            FLAG_SAME_WORDS);
    add_action(ACT_UNPARK, 0, "borrows on the reserve");

    // a start entry in the root whose address also holds a boundary in the
    // left leaf, which loses the deleted route's value to the walk
    add_action(ACT_PRELOAD, 26, "same address in the left leaf");
    add_cmd("same address in the left leaf", DEL, FAM_V6, 58, v6(64'h2004_0000_0000_0000, 0), 16,
            0, ST_SUCCESS);
    add_action(ACT_UNLOAD, 1000 + 58, "same address in the left leaf");

    // entries held in the root: a start, then a boundary
    add_action(ACT_PRELOAD, 12, "internal delete");
    add_cmd("internal delete", DEL, FAM_V6, 48, v6(64'h2001_0db8_0000_0004, 0), 64, 0);
    add_cmd("internal delete", DEL, FAM_V6, 48, v6(64'h2001_0db8_0000_000a, 0), 64, 0,
            ST_SUCCESS, FLAG_NO_WALK);
    for (int i = 0; i < 7; i++) begin
      if (i == 2) continue;
      add_cmd("internal delete", DEL, FAM_V6, 48, v6(64'h2001_0db8_0000_0000 + 2 * i, 0), 64, 0);
    end
    add_cmd("internal delete", DEL, FAM_V6, 48, v6(64'hffff_ffff_ffff_ffff, 0), 64, 0);

    // the boundary right after the start entry's leaf, held in the root:
    // every value of the range is in that leaf, so no walk runs, and a leaf
    // left under its minimum reads its sibling in the slot after the probe
    add_action(ACT_PRELOAD, 44, "boundary after its leaf");
    add_cmd("boundary after its leaf", DEL, FAM_V4, 80, v4(10, 0, 0, 22), 32, 0, ST_SUCCESS,
            FLAG_NO_WALK | FLAG_LATENCY, -1, LEAF_STAGE - 1);
    add_cmd("boundary after its leaf", DEL, FAM_V4, 80, v4(10, 0, 0, 6), 32, 0, ST_SUCCESS,
            FLAG_NO_WALK | FLAG_NO_READ | FLAG_SAME_WORDS, -1, LEAF_STAGE - 1);
    add_action(ACT_UNLOAD, 80, "boundary after its leaf");
    add_action(ACT_PRELOAD, 45, "boundary after its leaf");
    add_cmd("boundary after its leaf", DEL, FAM_V6, 81, v6(V6_BASE + 2, 0), 64, 0, ST_SUCCESS,
            FLAG_NO_WALK | FLAG_NO_READ, -1, LEAF_STAGE - 1);
    add_action(ACT_UNLOAD, 1000 + 81, "boundary after its leaf");

    // /63 routes that end where a host route ends, some of them at a boundary
    // held in an internal node, which counts up in place; then their deletes
    add_action(ACT_PRELOAD, 27, "shared internal boundary");
    for (int i = 0; i < 7; i++) begin
      add_cmd("shared internal boundary", INS, FAM_V6, 59, v6(V6_BASE + 2 * i, 0), 63, 'h590 + i);
    end
    for (int i = 0; i < 7; i++) begin
      add_cmd("shared internal boundary", DEL, FAM_V6, 59, v6(V6_BASE + 2 * i, 0), 63, 0);
    end
    add_action(ACT_UNLOAD, 1000 + 59, "shared internal boundary");

    // a route from the first leaf to a boundary held in an internal node that
    // the start entry's path does not pass, which counts up and down in place
    add_action(ACT_PRELOAD, 28, "internal boundary off the start path");
    add_cmd("internal boundary off the start path", INS, FAM_V4, 60, v4(10, 0, 0, 0), 25, 'h601,
            ST_SUCCESS);
    add_cmd("internal boundary off the start path", DEL, FAM_V4, 60, v4(10, 0, 0, 0), 25, 0,
            ST_SUCCESS);
    add_action(ACT_UNLOAD, 60, "internal boundary off the start path");

    split_delete_cases();
    root_boundary_cases();
    far_boundary_split_cases();
  endfunction

  // An insert whose boundary is already held in the second middle node, off
  // lane 0's path, while lane 0's full leaf and full middle node split. The
  // split's right half lands in lane 1's buffer at the boundary's level.
  function automatic void far_boundary_split_cases();
    for (int family = 0; family < 2; family++) begin
      add_action(ACT_PRELOAD, 48 + family, "boundary off the path of a split");
      add_cmd("boundary off the path of a split", INS, 1'(family), 86 + family,
              addr_key(1'(family), split_base(1'(family)) + 4096 - 128),
              tree_width(1'(family)) - 7, 'h860 + family, ST_SUCCESS);
      add_action(ACT_UNLOAD, family == FAM_V6 ? 1000 + 86 + family : 86 + family,
                 "boundary off the path of a split");
    end
  endfunction

  // A lone boundary in the root of three levels, whose predecessor is the
  // deleted start entry, the last entry of the first middle node's last leaf.
  // Lane 0's leaf serves it, so it runs in one pass with no walk.
  function automatic void root_boundary_cases();
    for (int family = 0; family < 2; family++) begin
      add_action(ACT_PRELOAD, 46 + family, "lone boundary in the root");
      add_cmd("lone boundary in the root", DEL, 1'(family), 84 + family,
              addr_key(1'(family), split_base(1'(family)) + 64), tree_width(1'(family)) - 6, 0,
              ST_SUCCESS, FLAG_NO_WALK);
      add_action(ACT_UNLOAD, family == FAM_V6 ? 1000 + 84 + family : 84 + family,
                 "lone boundary in the root");
    end
  endfunction

  // Deletes that run as a boundary pass and a start pass, each shape in
  // both families, with the cascades of either pass reaching the root.
  localparam int unsigned SPLIT_SHAPES = 6;
  localparam string SPLIT_LABEL[SPLIT_SHAPES] = '{
      "two leaves, boundary pass shrinks the root",
      "two leaves, start pass shrinks the root",
      "both internal, boundary pass merges",
      "both internal, both passes rebuild",
      "internal boundary, predecessor in another leaf",
      "internal boundary off the start path"
  };
  localparam int SPLIT_ROOT[SPLIT_SHAPES] = '{
      LEAF_STAGE, LEAF_STAGE, LEAF_STAGE - 1, LEAF_STAGE - 1, LEAF_STAGE - 1, LEAF_STAGE - 1
  };

  function automatic logic [ADDR_W-1:0] split_base(logic family);
    return family == FAM_V6 ? ADDR_W'(V6_BASE) : ADDR_W'(32'h0b00_0000);
  endfunction

  function automatic void split_delete_cases();
    for (int shape = 0; shape < SPLIT_SHAPES; shape++) begin
      for (int family = 0; family < 2; family++) begin
        int id;
        int vrf;
        id = 30 + 2 * shape + family;
        vrf = 62 + 2 * shape + family;
        add_action(ACT_PRELOAD, id, SPLIT_LABEL[shape]);
        add_cmd(SPLIT_LABEL[shape], DEL, 1'(family), vrf,
                addr_key(1'(family), split_base(1'(family)) + 64), tree_width(1'(family)) - 6, 0,
                ST_SUCCESS, FLAG_TWO_PASS, -1, SPLIT_ROOT[shape]);
        add_action(ACT_UNLOAD, family == FAM_V6 ? 1000 + vrf : vrf, SPLIT_LABEL[shape]);
      end
    end
  endfunction

  function automatic void push_route(logic family, int unsigned vrf, logic [ADDR_W-1:0] addr,
                                     int unsigned len, ref route_t added[$]);
    route_t route;
    route = '0;
    route.family = family;
    route.vrf = VRF_W'(vrf);
    route.prefix = addr_key(family, addr);
    route.len = LEN_W'(len);
    route.next_hop = NH_W'('h700 + 32 * vrf + added.size());
    added.push_back(route);
  endfunction

  // n entries (never one) on the addresses from an even base up: a route one
  // shorter than a host route and a host route sharing its boundary when n
  // is odd, then host routes.
  function automatic void pad_routes(logic family, int unsigned vrf, logic [ADDR_W-1:0] base,
                                     int unsigned n, ref route_t added[$]);
    logic [ADDR_W-1:0] addr;
    int unsigned left;
    addr = base;
    left = n;
    if (left % 2 == 1) begin
      push_route(family, vrf, addr, tree_width(family) - 1, added);
      push_route(family, vrf, addr + 1, tree_width(family), added);
      addr = addr + 3;
      left -= 3;
    end
    for (int unsigned i = 0; i < left / 2; i++) begin
      push_route(family, vrf, addr + 2 * i, tree_width(family), added);
    end
  endfunction

  // The deleted route covers [b+64, b+127] and ends at the boundary b+128.
  function automatic void preload_split(int shape, logic family, int unsigned vrf);
    route_t added[$];
    int sizes[$];
    int inner[$];
    logic [ADDR_W-1:0] base;
    int unsigned width;
    int unsigned m;
    base  = split_base(family);
    width = tree_width(family);
    m     = min_entries(CFG, family);
    case (shape)
      0: begin
        pad_routes(family, vrf, base, m, added);
        push_route(family, vrf, base + 64, width - 6, added);
        push_route(family, vrf, base + 66, width - 1, added);
        push_route(family, vrf, base + 67, width, added);
        pad_routes(family, vrf, base + 70, m - 3, added);
        sizes = '{m + 1, m};
      end
      1: begin
        pad_routes(family, vrf, base, m - 1, added);
        push_route(family, vrf, base + 64, width - 6, added);
        push_route(family, vrf, base + 65, width, added);
        pad_routes(family, vrf, base + 68, m - 3, added);
        push_route(family, vrf, base + 127, width, added);
        sizes = '{m, m};
      end
      2, 3: begin
        pad_routes(family, vrf, base, m, added);
        push_route(family, vrf, base + 64, width - 6, added);
        pad_routes(family, vrf, base + 66, shape == 2 ? m + 1 : m, added);
        pad_routes(family, vrf, base + 130, m, added);
        sizes = '{m, shape == 2 ? m + 1 : m, m};
      end
      4: begin
        pad_routes(family, vrf, base, m - 1, added);
        push_route(family, vrf, base + 64, width - 6, added);
        push_route(family, vrf, base + 65, width, added);
        pad_routes(family, vrf, base + 68, m - 1, added);
        pad_routes(family, vrf, base + 130, m, added);
        sizes = '{m, m, m};
      end
      default: begin
        // the start entry ends the first internal node's last leaf, and
        // the boundary opens the second internal node
        pad_routes(family, vrf, base, m * m + 2 * m - 1, added);
        push_route(family, vrf, base + 64, width - 6, added);
        pad_routes(family, vrf, base + 66, m + 1, added);
        pad_routes(family, vrf, base + 130, m * m + m - 1, added);
        inner = '{m, m};
        for (int i = 0; i < 2 * (m + 1); i++) sizes.push_back(m);
        preload_levels(family, vrf, added, inner, sizes);
        return;
      end
    endcase
    preload_table(family, vrf, added, sizes);
  endfunction

  // PARTLY APPLIED SPLIT DELETE
  // A root of one entry over two internal nodes of three, over eight IPv6
  // leaves. The deleted route b+64/58 starts in the last leaf under the
  // first internal node, which keeps its minimum after the start pass, and
  // its boundary b+128 ends the first leaf under the second one. The
  // boundary pass leaves that leaf under its minimum and reads its right
  // sibling, which reads uncorrectable in both copies. The start entry has
  // gone by then, so the route count must drop with it.
  localparam int PARTIAL_PRELOAD = 90;
  localparam int unsigned PARTIAL_VRF = 121;
  localparam int unsigned PARTIAL_LEN = 58;

  function automatic void preload_partial_split();
    route_t added[$];
    int inner[$];
    int sizes[$];
    logic [ADDR_W-1:0] base;
    base = ADDR_W'(V6_BASE);
    for (int unsigned i = 0; i < 7; i++) push_route(FAM_V6, PARTIAL_VRF, base + 2 * i, 64, added);
    push_route(FAM_V6, PARTIAL_VRF, base + 64, PARTIAL_LEN, added);
    push_route(FAM_V6, PARTIAL_VRF, base + 66, 64, added);
    push_route(FAM_V6, PARTIAL_VRF, base + 68, 64, added);
    for (int unsigned i = 0; i < 6; i++) push_route(FAM_V6, PARTIAL_VRF, base + 130 + 2 * i, 64, added);
    inner = '{3, 3};
    sizes = '{3, 3, 3, 4, 3, 3, 3, 3};
    preload_levels(FAM_V6, PARTIAL_VRF, added, inner, sizes);
  endfunction

  // Cascades through every level below the top: the root moves to the top
  // stage on a split and leaves it on a merge.
  function automatic void deep_cases();
    add_action(ACT_PRELOAD, 20, "deep split v4");
    add_cmd("deep split v4", INS, FAM_V4, 50, v4(10, 200, 0, 0), 16, 'hf01, ST_SUCCESS, 0, -1,
            first_stage(CFG, FAM_V4));
    add_action(ACT_UNLOAD, 50, "deep split v4");
    add_action(ACT_PRELOAD, 21, "deep split v6");
    add_cmd("deep split v6", INS, FAM_V6, 51, v6(64'h2001_0db8_ffff_0000, 0), 48, 'hf11,
            ST_SUCCESS, 0, -1, first_stage(CFG, FAM_V6));
    add_action(ACT_UNLOAD, 1000 + 51, "deep split v6");
    add_action(ACT_PRELOAD, 22, "deep merge v4");
    add_cmd("deep merge v4", DEL, FAM_V4, 52, v4(10, 0, 0, 0), 32, 0, ST_SUCCESS, 0, -1,
            first_stage(CFG, FAM_V4) + 1);
    add_action(ACT_UNLOAD, 52, "deep merge v4");
    add_action(ACT_PRELOAD, 23, "deep merge v6");
    add_cmd("deep merge v6", DEL, FAM_V6, 53, v6(V6_BASE, 0), 64, 0, ST_SUCCESS, 0, -1,
            first_stage(CFG, FAM_V6) + 1);
    add_action(ACT_UNLOAD, 1000 + 53, "deep merge v6");
  endfunction

  // Design review case R6 exactly, at the proof size: root [{32,4}], leaves
  // [{0,4},{16,0}] and [{48,0},{240,4}]. Inserting 32/3 needs both leaves and
  // then the root split, so it must be refused whole with no boundary left.
  function automatic void proof_cases();
    add_action(ACT_PRELOAD, 3, "R6");
    add_cmd("R6", INS, FAM_V4, 1, 32, 3, 'h61, ST_TREE_FULL);
    add_cmd("R6", DEL, FAM_V4, 1, 240, 4, 0, ST_SUCCESS);
    add_cmd("R6", INS, FAM_V4, 1, 248, 5, 'h62, ST_SUCCESS);
    add_cmd("R6", DEL, FAM_V4, 1, 0, 4, 0);
    add_cmd("small tree", INS, FAM_V4, 2, 16, 4, 'h71, ST_SUCCESS, FLAG_ONE_WAVE);
    add_cmd("root split", INS, FAM_V4, 2, 16, 5, 'h72, ST_SUCCESS, 0, -1, LEAF_STAGE - 1);
    add_cmd("small tree", DEL, FAM_V4, 2, 16, 4, 0);
    add_cmd("small tree", INS, FAM_V4, 2, 255, 8, 'h73, ST_SUCCESS);
    add_cmd("small tree", DEL, FAM_V4, 2, 16, 5, 0);
    add_cmd("small tree", INS, FAM_V6, 3, {8'h80, 120'h0}, 1, 'h74, ST_SUCCESS, FLAG_ONE_WAVE);
    add_cmd("small tree", INS, FAM_V6, 3, {8'h80, 120'h1}, CFG.ovf_key_w, 'h75, ST_SUCCESS);
    add_cmd("small tree", DEL, FAM_V6, 3, {8'h80, 120'h0}, 1, 0, ST_SUCCESS);

    // the rightmost path and the root full, at the top stage
    add_action(ACT_PRELOAD, 13, "tree full");
    add_cmd("tree full", INS, FAM_V4, 3, 200, 8, 'h81);
    add_cmd("tree full", INS, FAM_V4, 3, 4, 7, 'h82);
    add_cmd("tree full", DEL, FAM_V4, 3, 0, 8, 0, ST_SUCCESS);
    add_cmd("tree full", INS, FAM_V4, 3, 200, 8, 'h83);

    // merges up to the root, then the last entry
    add_action(ACT_PRELOAD, 14, "root shrink");
    add_cmd("root shrink", DEL, FAM_V6, 0, {8'h00, 120'h0}, 8, 0, ST_SUCCESS, 0, -1, LEAF_STAGE);
    add_cmd("last entry", DEL, FAM_V6, 0, {8'h40, 120'h0}, 8, 0, ST_SUCCESS, 0, -1, ROOT_NONE);

    // borrows from each side
    add_action(ACT_PRELOAD, 15, "borrow from the right");
    add_cmd("borrow from the right", DEL, FAM_V4, 0, 0, 8, 0, ST_SUCCESS, FLAG_SAME_WORDS, -1,
            LEAF_STAGE - 1);
    add_action(ACT_PRELOAD, 16, "borrow from the left");
    add_cmd("borrow from the left", DEL, FAM_V6, 1, {8'h80, 120'h0}, 1, 0, ST_SUCCESS,
            FLAG_SAME_WORDS, -1, LEAF_STAGE - 1);

    // no leaf entry left to move up: the start pass moves the boundary into
    // the root and borrows, the boundary pass merges and shrinks the root
    add_action(ACT_UNLOAD, 0, "no entry left to move up");
    add_action(ACT_UNLOAD, 1000 + 1, "no entry left to move up");
    for (int family = 0; family < 2; family++) begin
      add_action(ACT_PRELOAD, 42 + family, "no entry left to move up");
      add_cmd("no entry left to move up", DEL, 1'(family), family, addr_key(1'(family), 16),
              tree_width(1'(family)) - 4, 0, ST_SUCCESS, FLAG_TWO_PASS, -1, LEAF_STAGE);
    end
  endfunction

  // PRELOADED TREES

  function automatic void preload(int id);
    route_t added[$];
    int sizes[$];
    route_t route;
    case (id)
      1: begin
        // 68 routes of /24 with gaps give 136 entries: 15 leaves under a root of 14
        for (int i = 0; i < 68; i++) begin
          route = '{
              family: FAM_V4,
              vrf: 11,
              prefix: v4(60, 0, 2 * i, 0),
              len: 24,
              next_hop: NH_W'('hb00 + i)
          };
          added.push_back(route);
        end
        sizes = '{7, 7, 7, 15, 15, 8, 7, 7, 7, 7, 7, 7, 7, 7, 7};
        preload_table(FAM_V4, 11, added, sizes);
      end
      2: begin
        // 12 routes of /64 give 24 entries: 5 leaves of 4 under a root of 4
        for (int i = 0; i < 12; i++) begin
          route = '{
              family: FAM_V6,
              vrf: 12,
              prefix: v6(64'h2001_0db8_0000_0000 + 2 * i, 0),
              len: 64,
              next_hop: NH_W'('hc00 + i)
          };
          added.push_back(route);
        end
        sizes = '{4, 4, 4, 4, 4};
        preload_table(FAM_V6, 12, added, sizes);
      end
      3: begin
        route = '{family: FAM_V4, vrf: 1, prefix: 0, len: 4, next_hop: 'h60};
        added.push_back(route);
        route = '{family: FAM_V4, vrf: 1, prefix: 32, len: 4, next_hop: 'h61};
        added.push_back(route);
        route = '{family: FAM_V4, vrf: 1, prefix: 240, len: 4, next_hop: 'h62};
        added.push_back(route);
        sizes = '{2, 2};
        preload_table(FAM_V4, 1, added, sizes);
      end
      PARTIAL_PRELOAD: preload_partial_split();
      4: preload_shape(FAM_V4, 40, LEAF_STAGE - 3, max_entries(CFG, FAM_V4), 1'b1, 64'h0a00_0000);
      5: preload_shape(FAM_V6, 41, LEAF_STAGE - 4, max_entries(CFG, FAM_V6), 1'b1, V6_BASE);
      6: preload_shape(FAM_V4, 42, LEAF_STAGE - 4, 1, 1'b0, 64'h0a00_0000);
      7: preload_shape(FAM_V6, 43, LEAF_STAGE - 5, 1, 1'b0, V6_BASE);
      8, 9, 24, 25: begin
        host_routes(FAM_V6, id < 20 ? id + 36 : id + 32, V6_BASE, 15, added);
        sizes = '{3, 7, 3};
        preload_table(FAM_V6, id < 20 ? id + 36 : id + 32, added, sizes);
      end
      10, 11: begin
        host_routes(FAM_V4, id + 36, 64'h0a00_0000, 31, added);
        sizes = '{7, 15, 7};
        preload_table(FAM_V4, id + 36, added, sizes);
      end
      13: preload_shape(FAM_V4, 3, 0, max_entries(CFG, FAM_V4), 1'b1, '0);
      14: begin
        route = '{family: FAM_V6, vrf: 0, prefix: {8'h00, 120'h0}, len: 8, next_hop: 'h94};
        added.push_back(route);
        route = '{family: FAM_V6, vrf: 0, prefix: {8'h40, 120'h0}, len: 8, next_hop: 'h95};
        added.push_back(route);
        sizes = '{2, 1};
        preload_table(FAM_V6, 0, added, sizes);
      end
      15: begin
        host_routes(FAM_V4, 0, '0, 5, added);
        sizes = '{2, 2};
        preload_table(FAM_V4, 0, added, sizes);
      end
      16: begin
        route = '{family: FAM_V6, vrf: 1, prefix: {8'h00, 120'h0}, len: 7, next_hop: 'h91};
        added.push_back(route);
        route = '{family: FAM_V6, vrf: 1, prefix: {8'h01, 120'h0}, len: 8, next_hop: 'h92};
        added.push_back(route);
        route = '{family: FAM_V6, vrf: 1, prefix: {8'h80, 120'h0}, len: 1, next_hop: 'h93};
        added.push_back(route);
        sizes = '{2, 1};
        preload_table(FAM_V6, 1, added, sizes);
      end
      20:
      preload_shape(FAM_V4, 50, first_stage(CFG, FAM_V4) + 1, max_entries(CFG, FAM_V4), 1'b1,
                    64'h0a00_0000);
      21:
      preload_shape(FAM_V6, 51, first_stage(CFG, FAM_V6) + 1, max_entries(CFG, FAM_V6), 1'b1,
                    V6_BASE);
      22: preload_shape(FAM_V4, 52, first_stage(CFG, FAM_V4), 1, 1'b0, 64'h0a00_0000);
      23: preload_shape(FAM_V6, 53, first_stage(CFG, FAM_V6), 1, 1'b0, V6_BASE);
      26: begin
        route = '{family: FAM_V6, vrf: 58, prefix: v6(64'h0, 0), len: 31, next_hop: 'h581};
        added.push_back(route);
        route = '{family: FAM_V6, vrf: 58, prefix: v6(64'h2003_0000_0000_0000, 0), len: 16,
                  next_hop: 'h582};
        added.push_back(route);
        route = '{family: FAM_V6, vrf: 58, prefix: v6(64'h2004_0000_0000_0000, 0), len: 16,
                  next_hop: 'h583};
        added.push_back(route);
        route = '{family: FAM_V6, vrf: 58, prefix: v6(64'h8000_0001_0000_0000, 0), len: 33,
                  next_hop: 'h584};
        added.push_back(route);
        sizes = '{4, 3};
        preload_table(FAM_V6, 58, added, sizes);
      end
      12: begin
        host_routes(FAM_V6, 48, V6_BASE, 15, added);
        sizes = '{4, 6, 3};
        preload_table(FAM_V6, 48, added, sizes);
      end
      27: begin
        host_routes(FAM_V6, 59, V6_BASE + 1, 15, added);
        sizes = '{4, 6, 3};
        preload_table(FAM_V6, 59, added, sizes);
      end
      // 127 entries in three levels, 10.0.0.128 a boundary in the second node
      // of the middle level, off the leftmost path
      28: preload_shape(FAM_V4, 60, LEAF_STAGE - 2, 1, 1'b0, 64'h0a00_0039);
      30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41:
      preload_split((id - 30) / 2, 1'((id - 30) % 2), 62 + id - 30);
      // the boundary of the last route of a leaf opens the next leaf's
      // range in the root
      44: begin
        host_routes(FAM_V4, 80, 64'h0a00_0000, 31, added);
        sizes = '{7, 15, 7};
        preload_table(FAM_V4, 80, added, sizes);
      end
      45: begin
        host_routes(FAM_V6, 81, V6_BASE, 15, added);
        sizes = '{3, 4, 6};
        preload_table(FAM_V6, 81, added, sizes);
      end
      // proof size: the start entry in the root, and its successor's leaf
      // holds only the boundary
      42, 43: begin
        pad_routes(1'(id - 42), id - 42, '0, 2, added);
        push_route(1'(id - 42), id - 42, 16, tree_width(1'(id - 42)) - 4, added);
        sizes = '{2, 1};
        preload_table(1'(id - 42), id - 42, added, sizes);
      end
      // the start entry ends the first middle node, its lone boundary is
      // the root's entry
      46, 47: begin
        int inner[$];
        int unsigned m;
        m = min_entries(CFG, 1'(id - 46));
        pad_routes(1'(id - 46), 84 + id - 46, split_base(1'(id - 46)), m * m + 2 * m - 1, added);
        push_route(1'(id - 46), 84 + id - 46, split_base(1'(id - 46)) + 64,
                   tree_width(1'(id - 46)) - 6, added);
        pad_routes(1'(id - 46), 84 + id - 46, split_base(1'(id - 46)) + 130, m * m + 2 * m,
                   added);
        inner = '{m, m};
        for (int i = 0; i < 2 * (m + 1); i++) sizes.push_back(m);
        preload_levels(1'(id - 46), 84 + id - 46, added, inner, sizes);
      end
      // full leaves under a full first middle node, then the boundary X of
      // [X-2, X-1] as the first entry of the second middle node
      48, 49: begin
        logic family;
        int unsigned vrf;
        int inner[$];
        int unsigned m;
        int unsigned full;
        logic [ADDR_W-1:0] boundary;
        family = 1'(id - 48);
        vrf = 86 + id - 48;
        m = min_entries(CFG, family);
        full = max_entries(CFG, family);
        boundary = split_base(family) + 4096;
        pad_routes(family, vrf, split_base(family), full * full + 2 * full, added);
        pad_routes(family, vrf, boundary - 120, m, added);
        push_route(family, vrf, boundary - 2, tree_width(family) - 1, added);
        pad_routes(family, vrf, boundary + 2, m * m + m - 1, added);
        inner = '{full, m};
        for (int i = 0; i <= full; i++) sizes.push_back(full);
        for (int i = 0; i <= m; i++) sizes.push_back(m);
        preload_levels(family, vrf, added, inner, sizes);
      end
      default: fail($sformatf("no preload %0d", id));
    endcase
  endfunction

  // RANDOM COMMANDS
  // VRF 24 (both families) draws from a few routes only, so its trees often
  // empty and start again.
  localparam int unsigned RANDOM_VRF4[6] = '{21, 22, 23, 11, 24, 24};
  localparam int unsigned RANDOM_VRF6[4] = '{21, 22, 12, 24};
  localparam int unsigned SMALL_VRF = 24;
  localparam int unsigned SMALL_LEN4[4] = '{8, 16, 24, 32};
  localparam int unsigned SMALL_LEN6[4] = '{16, 48, 64, 96};
  localparam int unsigned LEN4[13] = '{1, 2, 8, 9, 15, 16, 17, 23, 24, 25, 30, 31, 32};
  localparam int unsigned LEN6[8] = '{1, 16, 31, 32, 33, 48, 63, 64};
  localparam int unsigned LEN_OVF[5] = '{65, 96, 100, 127, 128};
  localparam logic [31:0] ANCHOR4[8] = '{
      32'h0a00_0000,
      32'h0a01_0000,
      32'h0a01_0100,
      32'h0a01_0180,
      32'hac10_0000,
      32'hffff_ff00,
      32'h0000_0000,
      32'h8000_0000
  };
  localparam logic [63:0] ANCHOR6[6] = '{
      64'h2001_0db8_0000_0000,
      64'h2001_0db8_0001_0000,
      64'h2001_0db8_0000_0001,
      64'hffff_ffff_ffff_ff00,
      64'h0000_0000_0000_0000,
      64'h8000_0000_0000_0000
  };

  function automatic logic [KEY_W-1:0] random_prefix(logic family, int unsigned vrf,
                                                     int unsigned len);
    logic [31:0] addr4;
    logic [63:0] addr6;
    logic [63:0] low;
    if (PROOF_SIZE) return family == FAM_V4 ? KEY_W'(random_below(256)) : random128();
    if (family == FAM_V4) begin
      if (vrf == 11) addr4 = {16'h3c00, 8'(random_below(140)), 8'h00};
      else addr4 = ANCHOR4[random_below(8)];
      if (len > 0 && len <= 32) addr4 = addr4 + (random_below(4) << (32 - len));
      return KEY_W'(addr4);
    end
    if (vrf == 12) addr6 = 64'h2001_0db8_0000_0000 + random_below(30);
    else addr6 = ANCHOR6[random_below(6)];
    if (len > 0 && len <= 64) addr6 = addr6 + (64'(random_below(4)) << (64 - len));
    case (random_below(
        4
    ))
      0: low = '0;
      1: low = 64'h8000_0000_0000_0000;
      2: low = '1;
      default: low = random64();
    endcase
    return {addr6, low};
  endfunction

  // One command drawn against the current tables.
  function automatic action_t random_command();
    action_t action;
    route_t selected[$];
    route_t pick;
    logic family;
    int unsigned vrf;
    int unsigned len;
    int unsigned roll;
    logic [KEY_W-1:0] prefix;
    logic [3:0] opcode;
    action.kind = ACT_CMD;
    action.root_after = ROOT_ANY;
    action.partition = -1;
    action.wanted = -1;
    action.flags = 0;
    action.value = 0;
    action.label = "random";
    family = random_below(2) != 0;
    vrf = family == FAM_V4 ? RANDOM_VRF4[random_below(6)] : RANDOM_VRF6[random_below(4)];
    if (PROOF_SIZE) vrf = random_below(CFG.vrfs);
    roll   = random_below(100);
    opcode = OP_INSERT;
    if (roll < 3) begin
      // refused command
      action.label = "random refused";
      len = family == FAM_V4 ? 24 : 48;
      prefix = random_prefix(family, vrf, len);
      case (random_below(
          4
      ))
        0: opcode = 4'(3 + random_below(13));
        1: len = host_width(family) + 1 + random_below(255 - host_width(family));
        2: vrf = CFG.vrfs + random_below((1 << VRF_W) - CFG.vrfs);
        default:
        action.partition =
            int'((partition_of(vrf) + 1 + random_below(CFG.partitions - 1)) % CFG.partitions);
      endcase
    end else if (roll < 7) begin
      len = 0;
      prefix = random_below(2) != 0 ? '0 : random128();
      opcode = random_below(2) != 0 ? OP_INSERT : OP_DELETE;
    end else begin
      table_routes(routes, family, vrf, selected);
      roll = random_below(100);
      if (selected.size() > 0 && roll < 50) begin
        pick = selected[random_below(selected.size())];
        prefix = pick.prefix;
        len = pick.len;
        opcode = roll < 35 ? OP_DELETE : OP_INSERT;
      end else if (PROOF_SIZE) begin
        len = 1 + random_below(family == FAM_V4 ? tree_width(FAM_V4) : CFG.ovf_key_w);
        prefix = random_prefix(family, vrf, len) & prefix_mask(family, len);
        opcode = roll < 60 ? OP_DELETE : OP_INSERT;
      end else if (vrf == SMALL_VRF) begin
        len = family == FAM_V4 ? SMALL_LEN4[random_below(4)] : SMALL_LEN6[random_below(4)];
        prefix = family == FAM_V4 ? v4(10, 0, 0, 0) : v6(64'h2001_0db8_0000_0000, 0);
        prefix = prefix & prefix_mask(family, len);
        opcode = roll < 60 ? OP_DELETE : OP_INSERT;
      end else begin
        if (family == FAM_V6 && random_below(4) == 0) len = LEN_OVF[random_below(5)];
        else len = family == FAM_V4 ? LEN4[random_below(13)] : LEN6[random_below(8)];
        prefix = random_prefix(family, vrf, len) & prefix_mask(family, len);
        opcode = roll < 58 ? OP_DELETE : OP_INSERT;
      end
      if (random_below(2) != 0) begin
        prefix = prefix | (random128() & ~prefix_mask(family, len) &
                           (family == FAM_V4 ? KEY_W'(32'hffff_ffff) : '1));
      end
    end
    action.cmd = make_cmd(opcode, family, vrf, prefix, len, 1 + random_below((1 << NH_W) - 1));
    return action;
  endfunction

  // One overflow insert while the table has a free entry, then nothing.
  function automatic bit ovf_fill_command(ref action_t action);
    int used;
    logic [63:0] low;
    used = 0;
    foreach (routes[i]) if (route_kind(routes[i].family, routes[i].len) == KIND_OVF) used++;
    if (used >= CFG.ovf_entries) return 1'b0;
    low = {used, 32'h0};
    action.kind = ACT_CMD;
    action.root_after = ROOT_ANY;
    action.partition = -1;
    action.wanted = -1;
    action.flags = 0;
    action.value = 0;
    action.label = "overflow fill";
    action.cmd = make_cmd(OP_INSERT, FAM_V6, 30 + used % 4, v6(64'h2001_0db8_aaaa_0000 + used, low),
                          96, 'hd00 + used);
    return 1'b1;
  endfunction

  function automatic bit ovf_drain_command(ref action_t action);
    foreach (routes[i]) begin
      if (route_kind(
              routes[i].family, routes[i].len
          ) == KIND_OVF && routes[i].vrf >= 30 && routes[i].vrf < 34) begin
        action.kind = ACT_CMD;
        action.root_after = ROOT_ANY;
        action.partition = -1;
        action.wanted = ST_SUCCESS;
        action.flags = 0;
        action.value = 0;
        action.label = "overflow drain";
        action.cmd = make_cmd(OP_DELETE, FAM_V6, routes[i].vrf, routes[i].prefix, routes[i].len, 0);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // SCHEDULER SIDE AND COMMAND CHECKS
  typedef enum int {
    SCH_IDLE,
    SCH_GRANT,
    SCH_RUN,
    SCH_DONE
  } sched_state_e;

  sched_state_e sched_state;
  int unsigned idle_gap;
  action_t current;
  hem_status_e ref_status;
  int ref_delta;
  bit ref_full;
  string ref_why;  // shape of a delete that needs two removal passes
  int shape_count[string];
  int words_before;
  string tree_before;
  int first_bubble_id;  // number of the first bubble after reset, random when -1
  int cpl_count;
  hem_cpl_req_t cpl_taken;
  longint cpl_taken_cycle;
  longint cpl_first_cycle;
  bit cpl_waiting;
  hem_cpl_req_t cpl_held;
  int unsigned slot0_count;
  bit grant_in_slot0;
  int unsigned cpl_ready_pct;
  int status_count[int];
  int unsigned latency_sum;
  int unsigned latency_count;
  int unsigned latency_max;
  bit all_done;
  longint cmd_first_grant_cycle;
  int unsigned cmd_steps;

  logic drv_grant_valid;
  hem_grant_t drv_grant;
  logic drv_cpl_ready;

  // RANGE WALK MODEL
  // A walk is answered after a random delay, and no earlier than the last
  // write wave of the engine has passed its memories, because a real walk
  // probes behind that wave's bubble. Its rewrite goes to both memory copies
  // at the done, which a lookup between two bubbles may see at any point of
  // a real walk.
  // With walk_stop_pct a walk stops early at a random entry address and
  // returns it as the next key.
  logic drv_walk_ready;
  logic drv_walk_done;
  hem_walk_rsp_t drv_walk_rsp;
  bit walk_running;
  hem_walk_req_t walk_held;
  longint walk_due;
  int unsigned walk_frames;
  int unsigned walk_stop_pct;
  int unsigned walk_hold_frames;  // nonzero: every walk holds the engine this long
  int unsigned watchdog_cycles;
  int unsigned walk_count;  // walks of the command
  int unsigned walk_total;
  int unsigned walk_stops;
  int unsigned walk_errors;  // walks answered with an uncorrectable word
  int unsigned partial_count;  // commands partly applied
  hem_ctx_t resume_ctx;  // context of the last unfinished step

  function automatic bit walk_hits(hem_value_t value, hem_walk_req_t req);
    return req.below ? value.len < req.len : value.len == req.len;
  endfunction

  // Covering route of a route: the longest tree route of the table before
  // the command that holds its start with a shorter length.
  function automatic hem_value_t covering_value(route_t route);
    hem_value_t best;
    best = '0;
    foreach (routes_old[i]) begin
      if (routes_old[i].family != route.family || routes_old[i].vrf != route.vrf) continue;
      if (routes_old[i].len == 0 || routes_old[i].len >= route.len) continue;
      if (route_kind(route.family, routes_old[i].len) != KIND_TREE) continue;
      if (!route_contains(routes_old[i], route.prefix)) continue;
      if (routes_old[i].len > best.len) begin
        best = '{len: CODE_W'(routes_old[i].len), next_hop: routes_old[i].next_hop};
      end
    end
    return best;
  endfunction

  function automatic void walk_request_check(hem_walk_req_t req);
    route_t route;
    hem_walk_req_t expected;
    int index;
    route = '{
        family: cmd.family,
        vrf: cmd.vrf,
        prefix: cmd.prefix & prefix_mask(cmd.family, cmd.len),
        len: cmd.len,
        next_hop: cmd.next_hop
    };
    index = find_route(routes_old, route.family, route.vrf, route.prefix, route.len);
    expected = '0;
    expected.vrf = cmd.vrf;
    expected.family = cmd.family;
    expected.from = resume_ctx.valid ? resume_ctx.next_key : route_start(route);
    expected.to = route_end(route);
    expected.below = cmd.opcode == OP_INSERT && index < 0;
    expected.len = CODE_W'(cmd.len);
    if (cmd.opcode == OP_INSERT) expected.value = '{len: CODE_W'(cmd.len), next_hop: cmd.next_hop};
    else expected.value = covering_value(route);
    expected.frames = req.frames;
    if (cmd_kind != KIND_TREE || ref_status != ST_SUCCESS) begin
      fail($sformatf("%s: walk requested by a command that needs none", cmd_text()));
    end else if (req != expected) begin
      fail($sformatf(
           "%s: walk vrf %0d family %0d [%h, %h] below %0d len %0d value %0d/%0h, expected [%h, %h] below %0d value %0d/%0h",
           cmd_text(), req.vrf, req.family, req.from, req.to, req.below, req.len,
           req.value.len, req.value.next_hop, expected.from, expected.to, expected.below,
           expected.value.len, expected.value.next_hop));
    end else begin
      pass();
    end
    if (req.frames > slot0_count) begin
      fail($sformatf("%s: walk carries %0d frames, %0d seen since the grant", cmd_text(),
                     req.frames, slot0_count));
    end
  endfunction

  // Rewrites every node of the tree that holds an entry in [from, high].
  function automatic bit walk_apply(hem_walk_req_t req, logic [ADDR_W-1:0] high);
    hem_root_t root;
    hem_node_t node;
    int unsigned ptr;
    bit changed;
    bit wrote;
    bit on_tree[int];
    hem_entry_t entries[$];
    int words[$];
    wrote = 1'b0;
    root = root_read(req.family, req.vrf);
    if (!root.valid) return 1'b0;
    void'(walk_tree(req.family, req.vrf, 1'b0, entries, words));
    foreach (words[i]) begin
      ptr = words[i] % NODE_SPACE;
      node = node_read(req.family, class_stage(words[i] / NODE_SPACE), ptr);
      changed = 1'b0;
      for (int j = 0; j < node.count; j++) begin
        if (node.entries[j].addr < req.from || node.entries[j].addr > high) continue;
        if (walk_hits(node.entries[j].value, req)) begin
          node.entries[j].value = req.value;
          changed = 1'b1;
        end
        if (node.entries[j].code > req.len && walk_hits(node.entries[j].aux, req)) begin
          node.entries[j].aux = req.value;
          changed = 1'b1;
        end
      end
      if (changed) begin
        node_write(req.family, class_stage(words[i] / NODE_SPACE), ptr, node);
        wrote = 1'b1;
      end
    end
    return wrote;
  endfunction

  function automatic void walk_step(logic walk_valid_seen, hem_walk_req_t walk_seen,
                                    hem_vrf_use_t fault_seen);
    hem_entry_t entries[$];
    int words[$];
    logic [ADDR_W-1:0] cuts[$];
    logic [ADDR_W-1:0] high;
    drv_walk_done = 1'b0;
    if (walk_running && slot == 0) walk_frames++;
    if (walk_valid_seen && walk_running) fail("walk offered while one runs");
    if (walk_valid_seen && walk_ready) begin
      walk_request_check(walk_seen);
      walk_held = walk_seen;
      walk_running = 1'b1;
      walk_frames = walk_seen.frames;
      walk_due = walk_hold_frames != 0 ? cycle + 10 * walk_hold_frames : cycle + 10 + random_below(50);
      walk_count++;
      walk_total++;
    end else if (walk_running && cycle >= walk_due && !write_waves_in_flight()) begin
      high = walk_held.to;
      drv_walk_rsp = '0;
      drv_walk_rsp.finished = 1'b1;
      // A walk that meets a word bad in both replicas stops before its
      // first write and rewrites nothing.
      if ((current.flags & FLAG_WALK_ERROR) != 0 && walk_count == 1) begin
        drv_walk_rsp.finished = 1'b0;
        drv_walk_rsp.error = 1'b1;
        drv_walk_rsp.next_key = walk_held.from;
        walk_errors++;
      end else if ((current.flags & FLAG_BAD_AFTER_WALK) != 0) begin
        drv_walk_rsp.wrote = walk_apply(walk_held, high);
        bad_start_leaf();
      end else begin
        if (random_below(100) < walk_stop_pct) begin
          void'(walk_tree(walk_held.family, walk_held.vrf, 1'b0, entries, words));
          foreach (entries[i]) begin
            if (entries[i].addr > walk_held.from && entries[i].addr <= walk_held.to) begin
              if (cuts.size() == 0 || cuts[$] != entries[i].addr) cuts.push_back(entries[i].addr);
            end
          end
          if (cuts.size() > 0) begin
            drv_walk_rsp.finished = 1'b0;
            drv_walk_rsp.next_key = cuts[random_below(cuts.size())];
            high = drv_walk_rsp.next_key - 1'b1;
            walk_stops++;
          end
        end
        drv_walk_rsp.wrote = walk_apply(walk_held, high);
      end
      drv_walk_rsp.frames = FRAMES_W'(walk_frames);
      drv_walk_done = 1'b1;
      walk_running = 1'b0;
      check_lookups(cmd.family, cmd.vrf, probe_keys, routes_old, routes_new,
                    $sformatf("after a walk of %s", cmd_text()));
    end
    drv_walk_ready = !walk_running && !drv_walk_done && random_below(100) < 70;
    if (fault_seen.valid && (current.flags & FLAG_ECC) == 0) begin
      fail($sformatf("%s: faulted-VRF mark with no uncorrectable word", cmd_text()));
    end else if (fault_seen.valid) begin
      ecc_faults++;
      if (fault_seen.vrf != cmd.vrf) begin
        fail($sformatf("%s: fault of vrf %0d", cmd_text(), fault_seen.vrf));
      end
    end
  endfunction

  // Keys at the entries next to the command's range in the tree order, where
  // splits and merges move entries between nodes.
  function automatic void add_neighbour_keys(ref hem_entry_t present[$], input route_t route);
    int first;
    int last;
    logic [ADDR_W-1:0] high;
    first = -1;
    last = -1;
    high = route_end(route) == addr_ones(route.family) ? route_end(route) : route_end(route) + 1'b1;
    foreach (present[i]) begin
      if (present[i].addr >= route_start(route) && first < 0) first = i;
      if (present[i].addr <= high) last = i;
    end
    if (first < 0) first = present.size();
    for (int i = first - 12; i <= last + 12; i++) begin
      if (i < 0 || i >= present.size()) continue;
      add_tree_keys(cmd.family, present[i].addr, present[i].addr, probe_keys);
    end
  endfunction

  // Keys at the entries of the internal nodes on both search paths, which a
  // split or merge moves between levels.
  function automatic void add_path_keys(route_t route);
    bit on_path[int];
    hem_node_t node;
    logic [ADDR_W-1:0] addr;
    path_words(route.family, route.vrf, route_start(route), CODE_W'(route.len), on_path);
    if (route_end(route) != addr_ones(route.family))
      path_words(route.family, route.vrf, route_end(route) + 1'b1, '0, on_path);
    foreach (on_path[w]) begin
      if (class_stage(w / NODE_SPACE) == LEAF_STAGE) continue;
      node = node_read(route.family, class_stage(w / NODE_SPACE), w % NODE_SPACE);
      for (int i = 0; i < node.count; i++) begin
        addr = node.entries[i].addr;
        probe_keys.push_back(addr_key(route.family, addr));
        if (addr != 0) probe_keys.push_back(addr_key(route.family, addr - 1'b1));
      end
    end
  endfunction

  function automatic void plan_command();
    route_t route;
    hem_entry_t present[$];
    int words[$];
    int index;
    routes_old = routes;
    routes_new = routes;
    probe_keys.delete();
    cmd_kind = KIND_BAD;
    ref_status = ST_BAD_CMD;
    ref_delta = 0;
    ref_full = 1'b0;
    ref_why = "";
    words_before = 0;
    copy_splits = 0;
    if (!(cmd.opcode inside {OP_INSERT, OP_DELETE})) return;
    if (cmd.len > host_width(cmd.family)) return;
    if (cmd.vrf >= CFG.vrfs || cmd_part != partition_of(cmd.vrf)) return;
    route = '{
        family: cmd.family,
        vrf: cmd.vrf,
        prefix: cmd.prefix & prefix_mask(cmd.family, cmd.len),
        len: cmd.len,
        next_hop: cmd.next_hop
    };
    cmd_kind = route_kind(cmd.family, cmd.len);
    index = find_route(routes, route.family, route.vrf, route.prefix, route.len);
    if (cmd.opcode == OP_DELETE) begin
      if (index < 0) begin
        ref_status = ST_NOT_FOUND;
      end else begin
        ref_status = ST_SUCCESS;
        routes_new.delete(index);
        ref_delta = -1;
      end
    end else begin
      ref_status = ST_SUCCESS;
      if (index < 0) begin
        routes_new.push_back(route);
        ref_delta = 1;
      end else begin
        routes_new[index].next_hop = cmd.next_hop;
      end
    end
    if (cmd_kind == KIND_TREE) begin
      void'(walk_tree(cmd.family, cmd.vrf, 1'b0, present, words));
      words_before = words.size();
      tree_before = tree_dump(cmd.family, cmd.vrf);
      // A replace is a range walk only, so it is never refused.
      if (ref_status == ST_SUCCESS && (cmd.opcode == OP_DELETE || index < 0)) begin
        if (cmd.opcode == OP_DELETE) ref_why = ref_delete_shape(route);
        if (cmd.opcode == OP_INSERT) ref_full = ref_tree_full(route, present);
      end
      add_neighbour_keys(present, route);
      add_path_keys(route);
    end
    case (cmd_kind)
      KIND_TREE: add_tree_keys(cmd.family, route_start(route), route_end(route), probe_keys);
      KIND_OVF:  add_ovf_keys(route, probe_keys);
      default:   ;
    endcase
    add_random_keys(cmd.family, 4, probe_keys);
  endfunction

  function automatic void start_command(action_t action);
    current = action;
    case_label = action.label;
    cmd = action.cmd;
    cmd_part = action.partition >= 0 ? action.partition : partition_of(cmd.vrf);
    cmd_clear();
    plan_command();
    drv_grant = '0;
    drv_grant.partition = PART_W'(cmd_part);
    drv_grant.cmd = cmd;
    drv_grant_valid = 1'b1;
    resume_ctx = '0;
    walk_count = 0;
    cmd_steps = 0;
    cpl_count = 0;
    cpl_waiting = 1'b0;
    sched_state = SCH_GRANT;
  endfunction

  function automatic string cmd_text();
    return $sformatf(
        "%s %s vrf %0d prefix %h len %0d nh %0h part %0d",
        cmd.opcode == OP_INSERT ? "insert" : cmd.opcode == OP_DELETE ? "delete" : $sformatf(
            "opcode %0d", cmd.opcode
        ),
        cmd.family ? "v6" : "v4",
        cmd.vrf,
        cmd.prefix,
        cmd.len,
        cmd.next_hop,
        cmd_part
    );
  endfunction

  // Shadow words replace words the command unlinked, and the growth of a
  // class never exceeds the words charged to the partition.
  function automatic void words_check();
    int charged;
    bit ok;
    ok = 1'b1;
    for (int unsigned class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      charged = int'(cmd_adm_req.count[class_id]) - int'(cmd_adm_req.shadow[class_id]);
      if (cmd_adm_req.shadow[class_id] > cmd_class_frees[class_id]) begin
        fail($sformatf("%s: class %0d asked %0d shadow words but unlinked %0d", cmd_text(),
                       class_id, cmd_adm_req.shadow[class_id], cmd_class_frees[class_id]));
        ok = 1'b0;
      end
      if (cmd_class_pops[class_id] - cmd_class_frees[class_id] > charged) begin
        fail($sformatf("%s: class %0d grew by %0d words, %0d charged", cmd_text(), class_id,
                       cmd_class_pops[class_id] - cmd_class_frees[class_id], charged));
        ok = 1'b0;
      end
    end
    if (ok) pass();
  endfunction

  int unsigned long_steps;  // steps past 255 frames

  // Frames of a step against the slot-0 cycles from its grant. Whether the
  // grant and step cycles count is left open, and a step that saw no slot 0
  // may be charged one frame.
  function automatic void frames_check(hem_step_t step_seen);
    int unsigned frames_low;
    frames_low = slot0_count - (grant_in_slot0 ? 1 : 0) - (slot == 0 ? 1 : 0);
    if (frames_low > 255) long_steps++;
    if (step_seen.frames < frames_low || step_seen.frames > (slot0_count > 0 ? slot0_count : 1)) begin
      fail($sformatf(
           "step charged %0d frames, slot 0 came %0d times from grant to step",
           step_seen.frames,
           slot0_count
           ));
    end
  endfunction

  // An unfinished step leaves the walk's cursor and is granted again.
  function automatic void suspend_command(hem_step_t step_seen);
    cmd_steps++;
    if (cpl_count != 0) fail($sformatf("%s: unfinished step after a completion", cmd_text()));
    if (step_seen.partition != cmd_part) fail("unfinished step of another partition");
    frames_check(step_seen);
    if (!step_seen.ctx.valid || step_seen.ctx.next_key != walk_rsp.next_key ||
        step_seen.ctx.value != walk_held.value || walk_running || walk_rsp.finished) begin
      fail($sformatf("%s: unfinished step with context valid %0d key %h, walk stopped at %h",
                     cmd_text(), step_seen.ctx.valid, step_seen.ctx.next_key, walk_rsp.next_key));
    end else begin
      pass();
    end
    if (cmd_steps > 200) verdict_and_stop("a command did not finish in 200 steps");
    resume_ctx = step_seen.ctx;
    drv_grant.ctx = step_seen.ctx;
    drv_grant_valid = 1'b1;
    sched_state = SCH_GRANT;
  endfunction

  // A partly applied command changes the route count by the routes whose
  // start entry it removed, and nothing else is compared: its boundary may
  // stay behind.
  function automatic void partial_check();
    hem_entry_t entries[$];
    int words[$];
    bit start_left;
    int expected;
    start_left = 1'b0;
    void'(walk_tree(cmd.family, cmd.vrf, 1'b0, entries, words));
    foreach (entries[i]) begin
      if (entries[i].addr == tree_addr(cmd.family, cmd.prefix) && 32'(entries[i].code) == 32'(cmd.len))
        start_left = 1'b1;
    end
    expected = start_left ? 0 : ref_delta;
    if (cmd_delta != expected) begin
      fail($sformatf("%s: partly applied with its start entry %s, route count changed by %0d, expected %0d",
                     cmd_text(), start_left ? "kept" : "removed", cmd_delta, expected));
    end else begin
      pass();
    end
    routes = start_left ? routes_old : routes_new;
  endfunction

  function automatic void finish_command(hem_step_t step_seen);
    hem_status_e status;
    hem_status_e required;
    bit status_ok;
    bit directed;
    hem_root_t root;
    hem_entry_t entries[$];
    int words[$];
    int unsigned latency;
    logic [KEY_W-1:0] keys[$];
    route_t final_routes[$];
    bit partial;
    hem_status_e wanted_status;
    status = cpl_taken.status;

    // step and completion
    if (cpl_count != 1) fail($sformatf("step after %0d completions", cpl_count));
    else if (cpl_taken_cycle >= cycle) fail("step before its completion was accepted");
    if (step_seen.partition != cmd_part || !step_seen.finished) begin
      fail($sformatf("step partition %0d finished %0d", step_seen.partition, step_seen.finished));
    end
    frames_check(step_seen);
    if (cpl_count == 1 && (cpl_taken.partition != cmd_part || cpl_taken.cookie != cmd.cookie)) begin
      fail($sformatf(
           "completion partition %0d cookie %h, expected %0d %h",
           cpl_taken.partition,
           cpl_taken.cookie,
           cmd_part,
           cmd.cookie
           ));
    end

    // status
    // Judged in the specification's order: bad command, not found, tree
    // full, then the allocator's answer. No delete is unsupported.
    if (cmd_kind == KIND_BAD) required = ST_BAD_CMD;
    else if (ref_status != ST_SUCCESS) required = ref_status;
    else if (ref_full) required = ST_TREE_FULL;
    else if (cmd_adm_refused)
      required = cmd_kind == KIND_OVF && cmd_adm_status == ST_NO_SPACE ? ST_OVF_FULL : cmd_adm_status;
    else required = ref_status;
    if ((current.flags & FLAG_ECC) != 0) required = hem_status_e'(current.wanted);
    status_ok = status == required;
    if (current.wanted >= 0 && status != hem_status_e'(current.wanted)) status_ok = 1'b0;
    wanted_status = hem_status_e'(current.wanted);
    if (!status_ok) begin
      fail($sformatf(
           "%s: status %s, expected %s%s",
           cmd_text(),
           status.name(),
           required.name(),
           current.wanted >= 0 ? {" (case expects ", wanted_status.name(), ")"} : ""
           ));
      if (cmd_kind == KIND_TREE) begin
        $display("    reference: tree full %0d, splits %0d, %0d words, two passes: %s", ref_full,
                 copy_splits, words_before, ref_why == "" ? "no" : ref_why);
        $write("    tree before the command:\n%s", tree_before);
      end
    end else begin
      pass();
    end
    status_count[status] = status_count.exists(status) ? status_count[status] + 1 : 1;
    if (ref_why != "" && status == ST_SUCCESS) begin
      string shape;
      shape = {cmd.family ? "IPv6 " : "IPv4 ", ref_why};
      shape_count[shape] = shape_count.exists(shape) ? shape_count[shape] + 1 : 1;
    end
    directed = current.kind == ACT_CMD && current.label != "random" &&
        current.label != "random refused" && current.label != "overflow fill" &&
        current.label != "overflow drain";
    if (directed) $display("[%s] %s: %s", case_label, cmd_text(), status.name());

    // refused commands write nothing
    if (status == ST_PARTIAL) begin
      partial_check();
    end else if (status != ST_SUCCESS) begin
      if (cmd_write_ops != 0 || cmd_pops != 0 || cmd_frees != 0 || cmd_delta_count != 0) begin
        fail($sformatf(
             "%s: refused with %s but made %0d writes, %0d pops, %0d frees, %0d counts",
             cmd_text(),
             status.name(),
             cmd_write_ops,
             cmd_pops,
             cmd_frees,
             cmd_delta_count
             ));
      end
      routes = routes_old;
    end else begin
      if (cmd_delta != ref_delta || cmd_delta_count != (ref_delta < 0 ? -ref_delta : ref_delta)) begin
        fail($sformatf(
             "%s: route count changed by %0d in %0d steps, expected %0d",
             cmd_text(),
             cmd_delta,
             cmd_delta_count,
             ref_delta
             ));
      end
      routes = ref_status == ST_SUCCESS ? routes_new : routes_old;
      words_check();
    end

    // directed flags
    latency = int'(cpl_first_cycle - cmd_first_grant_cycle);
    if ((current.flags & FLAG_ONE_WAVE) != 0 && (cmd_write_waves != 1 || cmd_write_ops != 2)) begin
      fail($sformatf(
           "%s: %0d write waves with %0d writes, expected one wave with node and root",
           cmd_text(),
           cmd_write_waves,
           cmd_write_ops
           ));
    end
    if ((current.flags & FLAG_TWO_PASS) != 0 && ref_why == "") begin
      fail($sformatf("%s: the reference sees a delete that one removal pass does", cmd_text()));
    end
    if ((current.flags & FLAG_NO_WALK) != 0 && walk_count != 0) begin
      fail($sformatf("%s: %0d walks, expected none", cmd_text(), walk_count));
    end
    // Lane 1 of a delete's probe fetches the leaf's sibling, so a repair at
    // the leaf alone needs no read wave, unless lane 1 read the sibling or
    // its parent uncorrectable.
    if ((current.flags & FLAG_NO_READ) != 0 && cmd_read_slots >= 0) begin
      fail($sformatf("%s: a read wave after %0d free slots, expected none", cmd_text(),
                     cmd_read_slots));
    end
    if ((current.flags & FLAG_SIBLING_READ) != 0 && cmd_read_slots < 0) begin
      fail($sformatf("%s: no read wave, expected the sibling read again", cmd_text()));
    end
    if ((current.flags & FLAG_LATENCY) != 0 && latency > LATENCY_LIMIT) begin
      fail(
          $sformatf(
          "%s: completion %0d cycles after the grant, limit %0d", cmd_text(), latency, LATENCY_LIMIT
          ));
    end
    if (status == ST_SUCCESS && cmd_kind == KIND_TREE) begin
      latency_sum += latency;
      latency_count++;
      if (latency > latency_max) latency_max = latency;
    end

    // tables against the reference
    // A partly applied command leaves its VRF between the two tables, which
    // only the lookups can judge, so its tables are checked after the retry.
    cmd_active = 1'b0;
    partial = status == ST_PARTIAL && (current.flags & FLAG_ECC) != 0;
    if (partial) partial_count++;
    else check_all();
    if (cmd_kind == KIND_TREE) begin
      root = root_read(cmd.family, cmd.vrf);
      void'(walk_tree(cmd.family, cmd.vrf, 1'b0, entries, words));
      if ((current.flags & FLAG_SAME_WORDS) != 0 && words.size() != words_before) begin
        fail($sformatf("%s: %0d words linked after the command, %0d before", cmd_text(),
                       words.size(), words_before));
      end
      if (current.root_after == ROOT_NONE && root.valid) begin
        fail($sformatf("%s: root entry still valid", cmd_text()));
      end else if (current.root_after >= 0 &&
                   (!root.valid || root.stage != STAGE_W'(current.root_after))) begin
        fail($sformatf("%s: root valid %0d at stage %0d, expected stage %0d", cmd_text(),
                       root.valid, root.stage, current.root_after));
      end else if (current.root_after != ROOT_ANY) begin
        pass();
      end
      if (directed && status == ST_SUCCESS) begin
        $display("[%s]   %0d words, root %s stage %0d, %0d write waves, %0d pops, %0d frees",
                 case_label, words.size(), root.valid ? "at" : "invalid, was", root.stage,
                 cmd_write_waves, cmd_pops, cmd_frees);
      end
    end
    if (cmd_kind != KIND_BAD && status != ST_PARTIAL) begin
      table_keys(cmd.family, cmd.vrf, 24, keys);
      final_routes = partial ? routes_new : routes;
      check_lookups(cmd.family, cmd.vrf, keys, routes, final_routes, "after the command");
    end
    sched_state = SCH_IDLE;
    idle_gap = random_below(12);
  endfunction

  // UNCORRECTABLE WORDS
  // A mark makes copies of one word read uncorrectable: the root entry, the
  // default word, the leaf on the path of the action's key, that leaf's
  // sibling, the one a delete's probe fetches on lane 1 to repair it (the
  // right neighbour unless the leaf is the last child), or the leaf's
  // parent. Copy 1 of the root entry is read by lane 1, whose boundary path
  // is then probed again on both lanes.
  localparam int unsigned ECC_CLEAR = 0;
  localparam int unsigned ECC_ROOT = 1;
  localparam int unsigned ECC_DEFAULT = 2;
  localparam int unsigned ECC_LEAF = 3;
  localparam int unsigned ECC_SIBLING = 4;
  localparam int unsigned ECC_PARENT = 5;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int copy = 0; copy < 2; copy++) begin
        if (ecc_event[copy].valid) begin
          ecc_events_seen++;
          if (ecc_event[copy].ecc != ECC_UNCORRECTABLE) fail("ECC event not uncorrectable");
        end
      end
    end
  end

  function automatic void add_ecc(string label, int unsigned copies, int unsigned target,
                                  logic family, int unsigned vrf, logic [KEY_W-1:0] key);
    action_t action;
    action.kind = ACT_ECC;
    action.root_after = ROOT_ANY;
    action.cmd = make_cmd(INS, family, vrf, key, 0, 0);
    action.partition = -1;
    action.wanted = -1;
    action.flags = 0;
    action.value = int'(target * 4 + copies);
    action.label = label;
    actions.push_back(action);
  endfunction

  function automatic void ecc_mark(action_t action);
    int unsigned copies;
    int unsigned target;
    logic family;
    int unsigned vrf;
    hem_root_t root;
    hem_node_t node;
    logic [COUNT_W:0] rank;
    int unsigned ptr;
    int unsigned parent_ptr;
    int unsigned sibling;
    copies = action.value % 4;
    target = action.value / 4;
    family = action.cmd.family;
    vrf = action.cmd.vrf;
    if (target == ECC_CLEAR) begin
      ecc_clear();
      return;
    end
    root = lane_root_read(family, vrf);
    ptr = root.ptr;
    parent_ptr = 0;
    sibling = 0;
    for (int unsigned stage = root.stage; root.valid && stage < CFG.stages; stage++) begin
      node = lane_node_read(family, stage, ptr);
      rank = node_rank(node, tree_addr(family, action.cmd.prefix), '1);
      if (stage + 1 == CFG.stages) break;
      if (stage + 2 == CFG.stages) sibling = node.children[rank < node.count ? rank + 1 : rank - 1];
      parent_ptr = ptr;
      ptr = node.children[rank];
    end
    for (int copy = 0; copy < 2; copy++) begin
      if (!copies[copy]) continue;
      case (target)
        ECC_ROOT: ecc_bad_root[copy][table_index(family, vrf)] = 1'b1;
        ECC_DEFAULT: ecc_bad_default[copy][table_index(family, vrf)] = 1'b1;
        ECC_LEAF: ecc_bad_node[copy][node_index(family, LEAF_STAGE, ptr)] = 1'b1;
        ECC_PARENT: ecc_bad_node[copy][node_index(family, LEAF_STAGE - 1, parent_ptr)] = 1'b1;
        default: ecc_bad_node[copy][node_index(family, LEAF_STAGE, sibling)] = 1'b1;
      endcase
    end
    if (target >= ECC_SIBLING && (!root.valid || 32'(root.stage) == LEAF_STAGE)) begin
      fail($sformatf("[%s] no sibling to mark (parent %0d)", action.label, parent_ptr));
    end
  endfunction

  function automatic void partial_split_cases();
    logic [ADDR_W-1:0] base;
    base = ADDR_W'(V6_BASE);
    add_action(ACT_PRELOAD, PARTIAL_PRELOAD, "partial split delete");
    add_ecc("partial split delete", 3, ECC_SIBLING, FAM_V6, PARTIAL_VRF, addr_key(FAM_V6, base + 128));
    add_cmd("partial split delete", DEL, FAM_V6, PARTIAL_VRF, addr_key(FAM_V6, base + 64),
            PARTIAL_LEN, 0, ST_PARTIAL, FLAG_ECC | FLAG_TWO_PASS);
    add_action(ACT_UNLOAD, 1000 + PARTIAL_VRF, "partial split delete");
  endfunction

  // The walk's writes of the start leaf came back bad in both copies, so
  // the removal pass after it must stop.
  function automatic void bad_start_leaf();
    action_t action;
    action = current;
    action.kind = ACT_ECC;
    action.value = int'(ECC_LEAF * 4 + 3);
    ecc_mark(action);
  endfunction

  // Each word is read through its clean copy when the other is marked, and a
  // word marked in both copies stops the command before any write.
  // Steps past 255 frames: over a tree of several leaves, a long walk after
  // the structural part of an insert and before the removal passes of a
  // delete, then steps with most frames given to the scrubber.
  function automatic void long_step_cases();
    for (int i = 0; i < 40; i++) begin
      add_cmd("long steps", INS, FAM_V4, 110, v4(110, 2 * i, 0, 0), 16, 'hd00 + i, ST_SUCCESS);
    end
    add_action(ACT_LONG_STEPS, SCRUB_DEFAULT * 1000 + 280, "long walk");
    add_cmd("long walk", INS, FAM_V4, 110, v4(110, 0, 0, 0), 8, 'hd80, ST_SUCCESS);
    add_cmd("long walk", DEL, FAM_V4, 110, v4(110, 0, 0, 0), 8, 0, ST_SUCCESS);
    add_action(ACT_LONG_STEPS, SCRUB_LONG * 1000, "scrubber first");
    add_cmd("scrubber first", INS, FAM_V4, 110, v4(110, 0, 0, 0), 8, 'hd81, ST_SUCCESS);
    add_cmd("scrubber first", INS, FAM_V4, 110, v4(110, 41, 0, 0), 16, 'hd82, ST_SUCCESS);
    add_cmd("scrubber first", DEL, FAM_V4, 110, v4(110, 0, 0, 0), 8, 0, ST_SUCCESS);
    add_action(ACT_LONG_STEPS, SCRUB_DEFAULT * 1000, "long steps done");
  endfunction

  function automatic void ecc_cases();
    // root entry and leaf of the probe path
    add_cmd("ecc", INS, FAM_V4, 100, v4(100, 0, 0, 0), 8, 'hc00, ST_SUCCESS);
    add_cmd("ecc", INS, FAM_V4, 100, v4(100, 1, 0, 0), 16, 'hc01, ST_SUCCESS);
    add_ecc("ecc root copy 1", 2, ECC_ROOT, FAM_V4, 100, v4(100, 2, 0, 0));
    add_cmd("ecc root copy 1", INS, FAM_V4, 100, v4(100, 2, 0, 0), 16, 'hc02, ST_SUCCESS);
    add_ecc("ecc", 0, ECC_CLEAR, FAM_V4, 100, '0);
    add_ecc("ecc root copy 0", 1, ECC_ROOT, FAM_V4, 100, v4(100, 3, 0, 0));
    add_cmd("ecc root copy 0", DEL, FAM_V4, 100, v4(100, 1, 0, 0), 16, 0, ST_SUCCESS);
    add_ecc("ecc", 0, ECC_CLEAR, FAM_V4, 100, '0);
    add_ecc("ecc leaf copy 0", 1, ECC_LEAF, FAM_V4, 100, v4(100, 4, 0, 0));
    add_cmd("ecc leaf copy 0", INS, FAM_V4, 100, v4(100, 4, 0, 0), 16, 'hc04, ST_SUCCESS);
    add_ecc("ecc leaf copy 1", 2, ECC_LEAF, FAM_V4, 100, v4(100, 5, 0, 0));
    add_cmd("ecc leaf copy 1", INS, FAM_V4, 100, v4(100, 5, 0, 0), 16, 'hc05, ST_SUCCESS);
    add_ecc("ecc leaf both copies", 3, ECC_LEAF, FAM_V4, 100, v4(100, 6, 0, 0));
    add_cmd("ecc leaf both copies", INS, FAM_V4, 100, v4(100, 6, 0, 0), 16, 'hc06, ST_ECC_ERROR,
            FLAG_ECC);
    add_ecc("ecc", 0, ECC_CLEAR, FAM_V4, 100, '0);
    add_ecc("ecc root both copies", 3, ECC_ROOT, FAM_V4, 100, v4(100, 7, 0, 0));
    add_cmd("ecc root both copies", DEL, FAM_V4, 100, v4(100, 4, 0, 0), 16, 0, ST_ECC_ERROR,
            FLAG_ECC);
    add_ecc("ecc", 0, ECC_CLEAR, FAM_V4, 100, '0);

    // default word
    add_ecc("ecc default copy 0", 1, ECC_DEFAULT, FAM_V6, 101, '0);
    add_cmd("ecc default copy 0", INS, FAM_V6, 101, '0, 0, 'hc10, ST_SUCCESS);
    add_ecc("ecc default copy 1", 2, ECC_DEFAULT, FAM_V6, 101, '0);
    add_cmd("ecc default copy 1", DEL, FAM_V6, 101, '0, 0, 0, ST_SUCCESS);
    add_ecc("ecc default both copies", 3, ECC_DEFAULT, FAM_V6, 101, '0);
    add_cmd("ecc default both copies", INS, FAM_V6, 101, '0, 0, 'hc11, ST_ECC_ERROR, FLAG_ECC);
    add_ecc("ecc", 0, ECC_CLEAR, FAM_V6, 101, '0);

    // A leaf of eight /24 routes splits into 7 and 8 entries. Deleting the
    // first route leaves 5 in the first leaf, which borrows from its right
    // sibling after reading it.
    for (int unsigned i = 0; i < 16; i += 2) begin
      add_cmd("ecc sibling", INS, FAM_V4, 102, v4(102, 0, i, 0), 24, 'hc20 + i, ST_SUCCESS);
    end
    add_ecc("ecc sibling copy 0", 1, ECC_SIBLING, FAM_V4, 102, v4(102, 0, 0, 0));
    add_cmd("ecc sibling copy 0", DEL, FAM_V4, 102, v4(102, 0, 0, 0), 24, 0, ST_SUCCESS,
            FLAG_NO_READ);
    add_ecc("ecc", 0, ECC_CLEAR, FAM_V4, 102, '0);

    // Copy 1 of the sibling, or of its parent, is what lane 1 reads, so the
    // sibling is read again in a wave that returns both copies.
    for (int unsigned i = 0; i < 16; i += 2) begin
      add_cmd("ecc sibling copy 1", INS, FAM_V4, 106, v4(106, 0, i, 0), 24, 'hc60 + i, ST_SUCCESS);
    end
    add_ecc("ecc sibling copy 1", 2, ECC_SIBLING, FAM_V4, 106, v4(106, 0, 0, 0));
    add_cmd("ecc sibling copy 1", DEL, FAM_V4, 106, v4(106, 0, 0, 0), 24, 0, ST_SUCCESS,
            FLAG_SIBLING_READ);
    add_ecc("ecc", 0, ECC_CLEAR, FAM_V4, 106, '0);
    for (int unsigned i = 0; i < 16; i += 2) begin
      add_cmd("ecc parent copy 1", INS, FAM_V4, 107, v4(107, 0, i, 0), 24, 'hc70 + i, ST_SUCCESS);
    end
    add_ecc("ecc parent copy 1", 2, ECC_PARENT, FAM_V4, 107, v4(107, 0, 0, 0));
    add_cmd("ecc parent copy 1", DEL, FAM_V4, 107, v4(107, 0, 0, 0), 24, 0, ST_SUCCESS,
            FLAG_SIBLING_READ);
    add_ecc("ecc", 0, ECC_CLEAR, FAM_V4, 107, '0);
    for (int unsigned i = 0; i < 16; i += 2) begin
      add_cmd("ecc sibling", INS, FAM_V4, 103, v4(103, 0, i, 0), 24, 'hc30 + i, ST_SUCCESS);
    end
    add_ecc("ecc sibling both copies", 3, ECC_SIBLING, FAM_V4, 103, v4(103, 0, 0, 0));
    add_cmd("ecc sibling both copies", DEL, FAM_V4, 103, v4(103, 0, 0, 0), 24, 0, ST_ECC_ERROR,
            FLAG_ECC);
    add_ecc("ecc", 0, ECC_CLEAR, FAM_V4, 103, '0);
    add_cmd("ecc sibling after the clear", DEL, FAM_V4, 103, v4(103, 0, 0, 0), 24, 0,
            ST_SUCCESS);

    // A replace over several leaves is its walk alone, so a walk stopped on
    // an uncorrectable word ends it with ECC error and nothing written.
    for (int unsigned i = 0; i < 12; i++) begin
      add_cmd("walk error", INS, FAM_V4, 104, v4(104, 2 * i + 1, 0, 0), 16, 'hc50 + i, ST_SUCCESS);
    end
    add_cmd("walk error", INS, FAM_V4, 104, v4(104, 0, 0, 0), 8, 'hc40, ST_SUCCESS);
    add_cmd("walk error replace", INS, FAM_V4, 104, v4(104, 0, 0, 0), 8, 'hc42, ST_ECC_ERROR,
            FLAG_ECC | FLAG_WALK_ERROR);
    add_cmd("walk error replace again", INS, FAM_V4, 104, v4(104, 0, 0, 0), 8, 'hc42, ST_SUCCESS);

    // The delete of a covering route walks first. A start leaf bad in both
    // copies after the walk stops the removal pass, and the command, which
    // has written through its walk, ends partly applied. The retry finishes it.
    for (int unsigned i = 0; i < 12; i++) begin
      add_cmd("bad after walk", INS, FAM_V4, 105, v4(105, 2 * i + 1, 0, 0), 16, 'hc60 + i,
              ST_SUCCESS);
    end
    add_cmd("bad after walk", INS, FAM_V4, 105, v4(105, 0, 0, 0), 8, 'hc70, ST_SUCCESS);
    add_cmd("bad after walk delete", DEL, FAM_V4, 105, v4(105, 0, 0, 0), 8, 0, ST_PARTIAL,
            FLAG_ECC | FLAG_BAD_AFTER_WALK);
    add_ecc("ecc", 0, ECC_CLEAR, FAM_V4, 105, '0);
    add_cmd("bad after walk retry", DEL, FAM_V4, 105, v4(105, 0, 0, 0), 8, 0, ST_SUCCESS);
  endfunction

  // Picks the next action. Returns 0 when there is nothing left.
  function automatic bit next_action();
    action_t action;
    while (actions.size() > 0) begin
      action = actions.pop_front();
      // The tables are set up directly only once the last command's write
      // waves have passed their memories, because its completion may come
      // before that.
      if (action.kind inside {ACT_PRELOAD, ACT_UNLOAD, ACT_ECC} && write_waves_in_flight()) begin
        actions.push_front(action);
        idle_gap = 1;
        return 1'b1;
      end
      case (action.kind)
        ACT_CMD: begin
          start_command(action);
          return 1'b1;
        end
        ACT_RANDOM: begin
          if (action.value > 0) begin
            action.value--;
            actions.push_front(action);
            start_command(random_command());
            return 1'b1;
          end
        end
        ACT_PRELOAD: begin
          case_label = action.label;
          preload(action.value);
          check_all();
        end
        ACT_OVF_FILL: begin
          current = action;
          if (ovf_fill_command(current)) begin
            actions.push_front(action);
            start_command(current);
            return 1'b1;
          end
        end
        ACT_OVF_DRAIN: begin
          current = action;
          if (ovf_drain_command(current)) begin
            actions.push_front(action);
            start_command(current);
            return 1'b1;
          end
        end
        ACT_IDLE: begin
          idle_gap = action.value;
          return 1'b1;
        end
        ACT_PARK: park_words(action.value);
        ACT_ECC: ecc_mark(action);
        ACT_UNPARK: unpark_words();
        ACT_CAP: cap_partition(action.value, 1'b1);
        ACT_UNCAP: cap_partition(action.value, 1'b0);
        ACT_UNLOAD: begin
          unload_table(action.value >= 1000, action.value % 1000);
          check_all();
        end
        ACT_SETTINGS: begin
          cpl_ready_pct  = action.value % 1000;
          adm_refuse_pct = action.value / 1000;
        end
        ACT_LONG_STEPS: begin
          walk_hold_frames = action.value % 1000;
          scrub_pct = action.value / 1000;
          walk_stop_pct = walk_hold_frames != 0 ? 0 : 30;
          watchdog_cycles = action.value == SCRUB_DEFAULT * 1000 ? WATCHDOG_CYCLES
              : 20 * WATCHDOG_CYCLES;
          // The grant watchdog counts from the last grant, which a long step
          // leaves far behind.
          cmd_grant_cycle = cycle;
        end
        default: ;
      endcase
    end
    return 1'b0;
  endfunction

  function automatic void verdict_and_stop(string reason);
    $display("%s", reason);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $fatal(1, "tree engine testbench: %s", reason);
  endfunction

  function automatic void sched_step(logic grant_ready_seen, logic step_valid_seen,
                                     hem_step_t step_seen, logic cpl_valid_seen,
                                     hem_cpl_req_t cpl_seen);
    // completion sink
    if (cpl_valid_seen) begin
      if (!cmd_active) begin
        fail("completion with no command held");
      end else if (!cmd_cpl_posted) begin
        cmd_cpl_posted  = 1'b1;
        cpl_first_cycle = cycle;
      end
      if (cpl_waiting && cpl_seen != cpl_held) fail("completion changed while waiting");
      if (cpl_ready) begin
        cpl_count++;
        cpl_taken = cpl_seen;
        cpl_taken_cycle = cycle;
      end
    end else if (cpl_waiting) begin
      fail("completion withdrawn before it was accepted");
    end
    cpl_waiting = cpl_valid_seen && !cpl_ready;
    cpl_held = cpl_seen;
    drv_cpl_ready = random_below(100) < cpl_ready_pct;

    // step
    if (sched_state == SCH_RUN && slot == 0) slot0_count++;
    if (step_valid_seen) begin
      if (sched_state != SCH_RUN) fail("step without a grant");
      else if (!step_seen.finished) suspend_command(step_seen);
      else finish_command(step_seen);
    end

    case (sched_state)
      SCH_IDLE: begin
        if (idle_gap > 0) idle_gap--;
        else if (!next_action()) sched_state = SCH_DONE;
      end
      SCH_GRANT: begin
        if (grant_valid && grant_ready_seen) begin
          if (!cmd_active) cmd_first_grant_cycle = cycle;
          cmd_active = 1'b1;
          cmd_grant_cycle = cycle;
          slot0_count = slot == 0 ? 1 : 0;
          grant_in_slot0 = slot == 0;
          drv_grant_valid = 1'b0;
          sched_state = SCH_RUN;
        end
      end
      SCH_RUN: begin
        if (cycle - cmd_grant_cycle > watchdog_cycles) begin
          fail($sformatf("%s: no step %0d cycles after the grant", cmd_text(), watchdog_cycles));
          verdict_and_stop("watchdog");
        end
      end
      default: all_done = 1'b1;
    endcase
    if (sched_state == SCH_GRANT && cycle - cmd_grant_cycle > watchdog_cycles) begin
      verdict_and_stop("watchdog: grant not taken");
    end
    if (checks_failed >= MAX_FAILS) verdict_and_stop("too many failures");
  endfunction

  function automatic void model_reset();
    drv_wave_ready = 1'b0;
    drv_wave_done = 1'b0;
    drv_tap_root = '0;
    drv_tap_default = '0;
    clear_tap_nodes();
    drv_probe_rsp = '0;
    drv_ovf_probe_rsp = '0;
    drv_part_answer = '0;
    drv_adm_done = 1'b0;
    drv_adm_rsp = '0;
    drv_pop_done = 1'b0;
    drv_pop_ptr = '0;
    drv_grant_valid = 1'b0;
    drv_grant = '0;
    drv_cpl_ready = 1'b0;
    drv_wave_done_id = '0;
    drv_free_ready = 1'b0;
    flights.delete();
    if (first_bubble_id >= 0) bubble_id = WAVE_ID_W'(first_bubble_id);
    else bubble_id = WAVE_ID_W'(random_below(1 << WAVE_ID_W));
    drv_wave_id = bubble_id;
    free_waiting = 1'b0;
    offer_waiting = 1'b0;
    map_pending = 1'b0;
    adm_pending = 1'b0;
    pop_word_ptr.delete();
    pop_wait.delete();
    adm_active = 1'b0;
    cmd_active = 1'b0;
    sched_state = SCH_IDLE;
    idle_gap = 4;
    walk_running = 1'b0;
    drv_walk_ready = 1'b0;
    drv_walk_done = 1'b0;
    drv_walk_rsp = '0;
    resume_ctx = '0;
  endfunction

  // CLOCK, RESET AND THE CYCLE LOOP
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      slot <= '0;
      grant_valid <= 1'b0;
      grant <= '0;
      cpl_ready <= 1'b0;
      part_answer <= '0;
      adm_done <= 1'b0;
      adm_rsp <= '0;
      pop_done <= 1'b0;
      pop_ptr <= '0;
      wave_ready <= 1'b0;
      wave_id <= drv_wave_id;
      wave_done <= 1'b0;
      wave_done_id <= '0;
      free_ready <= 1'b0;
      tap_root_read <= '0;
      tap_root <= '0;
      tap_default <= '0;
      tap_node_read <= drv_tap_node;
      tap_node <= drv_tap_node;
      probe_rsp <= '0;
      ovf_probe_rsp <= '0;
      walk_ready <= 1'b0;
      walk_done <= 1'b0;
      walk_rsp <= '0;
    end else begin
      cycle++;
      // Every output of the engine is read here and handed to the models.
      // A function that reads an output itself can see the value after this
      // clock edge in Verilator, which builds this testbench with its
      // functions out of line.
      // A wave is taken ahead of the completion and the frees of its cycle,
      // which may name it as the last.
      map_step(part_query, route_delta);
      lanes_step(slot, wave_ready, wave_id, wave_valid, wave, engine_vrf);
      alloc_step(adm_valid, adm, adm_release, pop_valid, pop_class, free_valid, free_ready, free);
      sched_step(grant_ready, step_valid, step, cpl_valid, cpl);
      walk_step(walk_valid, walk_req, fault);

      slot <= slot == SLOT_W'(CFG.frame_len - 1) ? '0 : slot + 1'b1;
      grant_valid <= drv_grant_valid;
      grant <= drv_grant;
      cpl_ready <= drv_cpl_ready;
      part_answer <= drv_part_answer;
      adm_done <= drv_adm_done;
      adm_rsp <= drv_adm_rsp;
      pop_done <= drv_pop_done;
      pop_ptr <= drv_pop_ptr;
      wave_ready <= drv_wave_ready;
      wave_id <= drv_wave_id;
      wave_done <= drv_wave_done;
      wave_done_id <= drv_wave_done_id;
      free_ready <= drv_free_ready;
      tap_root_read <= drv_tap_root;
      tap_root <= tap_root_read;
      tap_default <= drv_tap_default;
      tap_node_read <= drv_tap_node;
      tap_node <= tap_node_read;
      probe_rsp <= drv_probe_rsp;
      ovf_probe_rsp <= drv_ovf_probe_rsp;
      walk_ready <= drv_walk_ready;
      walk_done <= drv_walk_done;
      walk_rsp <= drv_walk_rsp;
    end
  end

  // TEST SEQUENCE
  hem_status_e status_name;

  // Reset starts high so that it falls even when every variable starts at a
  // random value.
  initial begin
    rst_n = 1'b1;
    cycle = 0;
    all_done = 1'b0;
    cpl_ready_pct = 70;
    adm_refuse_pct = 0;
    scrub_pct = SCRUB_DEFAULT;
    scrub_idle_pct = 30;
    walk_stop_pct = 30;
    walk_hold_frames = 0;
    watchdog_cycles = WATCHDOG_CYCLES;
    long_steps = 0;
    walk_total = 0;
    walk_stops = 0;
    walk_errors = 0;
    partial_count = 0;
    free_ready_pct = 60;
    write_wave_count = 0;
    wave_serial = 0;
    waves_in_flight_max = 0;
    scrub_waves = 0;
    adm_wait_count = 0;
    cmd_serial = 0;
    if (!$value$plusargs("tb_fault_wave=%d", fault_wave)) fault_wave = -1;
    if (!$value$plusargs("tb_first_wave_id=%d", first_bubble_id)) first_bubble_id = -1;
    latency_sum   = 0;
    latency_count = 0;
    latency_max   = 0;
    alloc_init();
    if (PARTIAL_SPLIT) begin
      partial_split_cases();
    end else if (DEEP) begin
      deep_cases();
    end else begin
      if (PROOF_SIZE) proof_cases();
      else begin
        directed_cases();
        ecc_cases();
        long_step_cases();
      end
      add_action(ACT_SETTINGS, 12 * 1000 + 50, "random");
      add_action(ACT_RANDOM, RANDOM_COMMANDS, "random");
    end
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (all_done);
    @(posedge clk);

    if (adm_active) fail("admission still active at the end");
    $display("status counts:");
    foreach (status_count[code]) begin
      status_name = hem_status_e'(code);
      $display("  %s: %0d", status_name.name(), status_count[code]);
    end
    $display("engine waves in flight at most %0d, scrubber waves %0d, admissions kept waiting %0d",
             waves_in_flight_max, scrub_waves, adm_wait_count);
    $display("range walks %0d, stopped early %0d, stopped on an error %0d", walk_total, walk_stops,
             walk_errors);
    $display("deletes in two removal passes:");
    foreach (shape_count[shape]) $display("  %s: %0d", shape, shape_count[shape]);
    if (latency_count > 0) begin
      $display("tree commands: %0d, grant to completion mean %0d, max %0d cycles",
               latency_count, latency_sum / latency_count, latency_max);
    end
    // Five commands stop on a word bad in both copies, each counted twice,
    // and every walk error marks its VRF once, with no event of the engine.
    if (!DEEP && !PROOF_SIZE && !PARTIAL_SPLIT) begin
      $display("steps past 255 frames %0d", long_steps);
      if (long_steps < 2) begin
        fail($sformatf("%0d steps held the engine past 255 frames, expected 2 at least",
                       long_steps));
      end else begin
        pass();
      end
      if (walk_errors != 1) begin
        fail($sformatf("%0d walks answered with an error, expected 1", walk_errors));
      end else begin
        pass();
      end
      if (partial_count != 1) begin
        fail($sformatf("%0d commands partly applied, expected 1", partial_count));
      end else begin
        pass();
      end
      if (ecc_faults != 4 + walk_errors + partial_count ||
          ecc_events_seen != 8 + 2 * partial_count) begin
        fail($sformatf("%0d faulted-VRF marks and %0d ECC events, expected %0d and %0d",
                       ecc_faults, ecc_events_seen, 4 + walk_errors + partial_count,
                       8 + 2 * partial_count));
      end else begin
        pass();
      end
    end
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "tree engine testbench failed");
    $finish;
  end

endmodule
