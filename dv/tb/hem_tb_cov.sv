// Functional coverage of the update path, sampled at the ports of its units.
// Testbench code: bookkeeping in clocked blocks is blocking on purpose.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */

// Bin counts kept beside the covergroups and printed at the end of a run,
// because only one of the two simulators writes covergroup data. The names
// follow its data files: group, coverpoint or cross, then the bins joined
// by _x_.
package hem_tb_cov_pkg;
  class hem_bin_count;
    int unsigned hits[string];

    function void declare(string name);
      hits[name] = 0;
    endfunction

    function void hit(string name);
      hits[name]++;
    endfunction

    function void print();
      foreach (hits[name]) $display("coverage bin %s %0d", name, hits[name]);
    endfunction
  endclass
endpackage

// TREE ENGINE
// Every command is classified at its completion from what crossed the
// engine's ports since its first grant: probes, the words admitted per
// class, the words freed, sibling reads, walks and suspended steps.
module hem_tb_cov_engine
  import hem_pkg::*;
  import hem_tb_cov_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                grant_valid_i,
    input logic                                                grant_ready_o,
    input hem_grant_t                                          grant_i,
    input logic                                                step_valid_o,
    input hem_step_t                                           step_o,
    input logic                                                cpl_valid_o,
    input logic                                                cpl_ready_i,
    input hem_cpl_req_t                                        cpl_o,
    input logic                                                adm_done_i,
    input hem_adm_req_t                                        adm_o,
    input hem_adm_rsp_t                                        adm_rsp_i,
    input logic                                                free_valid_o,
    input logic                                                free_ready_i,
    input hem_free_t                                           free_o,
    input logic                                                wave_valid_o,
    input logic                                                wave_ready_i,
    input hem_wave_t                                           wave_o,
    input logic             [WAVE_ID_W-1:0]                    wave_id_i,
    input hem_tap_node_t    [          1:0][1:0][MAX_STAGES-1:0] tap_node_i,
    input logic                                                walk_valid_o,
    input logic                                                walk_ready_i
);
  localparam int unsigned LEAF_STAGE = CFG.stages - 1;

  typedef enum int {
    OUT_SINGLE_PASS,
    OUT_LEAF_SPLIT,
    OUT_SPLIT_CASCADE,
    OUT_ROOT_SPLIT,
    OUT_TREE_FULL,
    OUT_BORROW_LEFT,
    OUT_BORROW_RIGHT,
    OUT_MERGE,
    OUT_ROOT_SHRINK,
    OUT_INTERNAL_DELETE,
    OUT_TWO_PASS,
    OUT_WALK,
    OUT_SUSPENDED_WALK,
    OUT_RESUMED_WALK
  } outcome_e;

  // COMMAND RECORD
  hem_cmd_t                                    cmd;
  int unsigned                                 probes;
  int unsigned                                 walks;
  int unsigned                                 popped     [NUM_CLASSES];
  int unsigned                                 shadow     [NUM_CLASSES];
  int unsigned                                 freed      [NUM_CLASSES];
  logic        [     PTR_W-1:0]                sibling    [MAX_STAGES];
  logic                                        sibling_read[MAX_STAGES];
  hem_tap_node_t                               path       [MAX_STAGES];
  hem_tap_node_t                               first_path [MAX_STAGES];
  logic        [ WAVE_ID_W-1:0]                probe_id;
  logic                                        probe_seen;
  hem_probe_t                                  first_probe;

  // Covergroup inputs
  logic                                        cov_opcode;
  logic                                        cov_family;
  outcome_e                                    cov_outcome;
  hem_status_e                                 cov_status;

  covergroup cg_outcome;
    option.per_instance = 1;
    opcode: coverpoint cov_opcode {bins insert = {1'b0}; bins delete = {1'b1};}
    family: coverpoint cov_family {bins ipv4 = {1'b0}; bins ipv6 = {1'b1};}
    outcome: coverpoint cov_outcome {
      bins single_pass = {OUT_SINGLE_PASS};
      bins leaf_split = {OUT_LEAF_SPLIT};
      bins split_cascade = {OUT_SPLIT_CASCADE};
      bins root_split = {OUT_ROOT_SPLIT};
      bins tree_full = {OUT_TREE_FULL};
      bins borrow_left = {OUT_BORROW_LEFT};
      bins borrow_right = {OUT_BORROW_RIGHT};
      bins merge = {OUT_MERGE};
      bins root_shrink = {OUT_ROOT_SHRINK};
      bins internal_delete = {OUT_INTERNAL_DELETE};
      bins two_pass = {OUT_TWO_PASS};
      bins walk = {OUT_WALK};
      bins suspended_walk = {OUT_SUSPENDED_WALK};
      bins resumed_walk = {OUT_RESUMED_WALK};
    }
    opcode_family_outcome: cross opcode, family, outcome;
  endgroup

  covergroup cg_status;
    option.per_instance = 1;
    status: coverpoint cov_status {
      bins success = {ST_SUCCESS};
      bins not_found = {ST_NOT_FOUND};
      bins cap_exceeded = {ST_CAP_EXCEEDED};
      bins no_space = {ST_NO_SPACE};
      bins tree_full = {ST_TREE_FULL};
      bins ovf_full = {ST_OVF_FULL};
      bins bad_cmd = {ST_BAD_CMD};
      bins ecc_error = {ST_ECC_ERROR};
      bins partial = {ST_PARTIAL};
      bins unsupported = {ST_UNSUPPORTED};
    }
    opcode: coverpoint cov_opcode {bins insert = {1'b0}; bins delete = {1'b1};}
  endgroup

  cg_outcome    outcome_cg = new();
  cg_status     status_cg = new();
  hem_bin_count bin_count = new();

  function automatic string outcome_name(outcome_e outcome);
    case (outcome)
      OUT_SINGLE_PASS: return "single_pass";
      OUT_LEAF_SPLIT: return "leaf_split";
      OUT_SPLIT_CASCADE: return "split_cascade";
      OUT_ROOT_SPLIT: return "root_split";
      OUT_TREE_FULL: return "tree_full";
      OUT_BORROW_LEFT: return "borrow_left";
      OUT_BORROW_RIGHT: return "borrow_right";
      OUT_MERGE: return "merge";
      OUT_ROOT_SHRINK: return "root_shrink";
      OUT_INTERNAL_DELETE: return "internal_delete";
      OUT_TWO_PASS: return "two_pass";
      OUT_WALK: return "walk";
      OUT_SUSPENDED_WALK: return "suspended_walk";
      default: return "resumed_walk";
    endcase
  endfunction

  function automatic string status_name(hem_status_e status);
    case (status)
      ST_SUCCESS: return "success";
      ST_NOT_FOUND: return "not_found";
      ST_CAP_EXCEEDED: return "cap_exceeded";
      ST_NO_SPACE: return "no_space";
      ST_TREE_FULL: return "tree_full";
      ST_OVF_FULL: return "ovf_full";
      ST_BAD_CMD: return "bad_cmd";
      ST_ECC_ERROR: return "ecc_error";
      ST_PARTIAL: return "partial";
      default: return "unsupported";
    endcase
  endfunction

  function automatic string opcode_name(logic deletion);
    return deletion ? "delete" : "insert";
  endfunction

  function automatic string family_name(logic family);
    return family ? "ipv6" : "ipv4";
  endfunction

  initial begin
    for (int op = 0; op < 2; op++) begin
      bin_count.declare({"cg_outcome.opcode.", opcode_name(op[0])});
      bin_count.declare({"cg_outcome.family.", family_name(op[0])});
      bin_count.declare({"cg_status.opcode.", opcode_name(op[0])});
      for (int family = 0; family < 2; family++) begin
        for (int outcome = OUT_SINGLE_PASS; outcome <= OUT_RESUMED_WALK; outcome++) begin
          bin_count.declare({"cg_outcome.outcome.", outcome_name(outcome_e'(outcome))});
          bin_count.declare({"cg_outcome.opcode_family_outcome.", opcode_name(op[0]), "_x_",
                        family_name(family[0]), "_x_", outcome_name(outcome_e'(outcome))});
        end
      end
    end
    for (int status = int'(ST_SUCCESS); status <= int'(ST_UNSUPPORTED); status++) begin
      bin_count.declare({"cg_status.status.", status_name(hem_status_e'(status))});
    end
  end

  final bin_count.print();

  function automatic void sample_outcome(outcome_e outcome);
    cov_opcode  = cmd.opcode == OP_DELETE;
    cov_family  = cmd.family;
    cov_outcome = outcome;
    outcome_cg.sample();
    bin_count.hit({"cg_outcome.opcode.", opcode_name(cov_opcode)});
    bin_count.hit({"cg_outcome.family.", family_name(cov_family)});
    bin_count.hit({"cg_outcome.outcome.", outcome_name(outcome)});
    bin_count.hit({"cg_outcome.opcode_family_outcome.", opcode_name(cov_opcode), "_x_",
              family_name(cov_family), "_x_", outcome_name(outcome)});
  endfunction

  function automatic void clear_record();
    probes = 0;
    walks = 0;
    probe_seen = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      popped[c] = 0;
      shadow[c] = 0;
      freed[c]  = 0;
    end
    for (int s = 0; s < MAX_STAGES; s++) begin
      sibling_read[s] = 1'b0;
      path[s]         = '0;
      first_path[s]   = '0;
    end
  endfunction

  function automatic logic [ADDR_W-1:0] tree_addr(hem_probe_t probe);
    return probe.family ? ADDR_W'(probe.key[KEY_W-1-:CFG.key_w6]) : ADDR_W'(probe.key[CFG.key_w4-1:0]);
  endfunction

  // Side of the sibling a node at stage was rebuilt with, from its parent
  // on the probe path: 1 left, 2 right, 0 unknown.
  function automatic int sibling_side(int unsigned stage);
    hem_node_t parent;
    if (stage == 0 || !sibling_read[stage] || !path[stage].valid || !path[stage-1].valid) return 0;
    parent = path[stage-1].node;
    for (int j = 0; j <= int'(parent.count) && j < MAX_CHILDREN; j++) begin
      if (parent.children[j] == path[stage].ptr) begin
        if (j > 0 && parent.children[j-1] == sibling[stage]) return 1;
        if (j < int'(parent.count) && parent.children[j+1] == sibling[stage]) return 2;
      end
    end
    return 0;
  endfunction

  function automatic bit internal_start(hem_probe_t probe);
    logic [ADDR_W-1:0] addr;
    addr = tree_addr(probe);
    for (int s = 0; s < int'(LEAF_STAGE); s++) begin
      if (first_path[s].valid) begin
        for (int i = 0; i < MAX_ENTRIES; i++) begin
          if (i < int'(first_path[s].node.count) && first_path[s].node.entries[i].addr == addr &&
              first_path[s].node.entries[i].code == probe.code) begin
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void classify(hem_status_e status);
    int unsigned split_classes;
    int unsigned splits;
    int unsigned new_roots;
    int unsigned merges;
    int unsigned words;
    bit          root_freed;
    split_classes = 0;
    splits = 0;
    new_roots = 0;
    merges = 0;
    words = 0;
    root_freed = 1'b0;
    cov_status = status;
    cov_opcode = cmd.opcode == OP_DELETE;
    status_cg.sample();
    bin_count.hit({"cg_status.status.", status_name(status)});
    bin_count.hit({"cg_status.opcode.", opcode_name(cov_opcode)});
    if (status == ST_TREE_FULL) sample_outcome(OUT_TREE_FULL);
    if (walks != 0 && (status == ST_SUCCESS || status == ST_PARTIAL)) sample_outcome(OUT_WALK);
    if (status != ST_SUCCESS) return;
    for (int c = 0; c < CLASS_OVF; c++) words += popped[c] + freed[c];
    if (probes >= 3) sample_outcome(OUT_TWO_PASS);
    if (probes == 1 && walks == 0 && words == 0) sample_outcome(OUT_SINGLE_PASS);
    if (cmd.opcode == OP_INSERT) begin
      for (int c = 0; c < CLASS_OVF; c++) begin
        if (shadow[c] != 0) split_classes++;
        splits += shadow[c];
        if (popped[c] > 2 * shadow[c]) new_roots++;
      end
      if (shadow[class_of(cmd.family, LEAF_STAGE)] != 0) sample_outcome(OUT_LEAF_SPLIT);
      if (split_classes >= 2) sample_outcome(OUT_SPLIT_CASCADE);
      if (splits != 0 && new_roots != 0) sample_outcome(OUT_ROOT_SPLIT);
    end else if (cmd.opcode == OP_DELETE) begin
      for (int s = 0; s < MAX_STAGES; s++) begin
        int unsigned c;
        c = class_of(cmd.family, s);
        if (popped[c] == 1) merges++;
        if (popped[c] == 2) begin
          case (sibling_side(s))
            1: sample_outcome(OUT_BORROW_LEFT);
            2: sample_outcome(OUT_BORROW_RIGHT);
            default: ;
          endcase
        end
        if (popped[c] == 0 && freed[c] != 0) root_freed = 1'b1;
      end
      if (merges != 0) sample_outcome(OUT_MERGE);
      if (merges != 0 && root_freed) sample_outcome(OUT_ROOT_SHRINK);
      if (first_probe.valid && internal_start(first_probe)) sample_outcome(OUT_INTERNAL_DELETE);
    end
  endfunction

  // PORT EVENTS
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_record();
      cmd = '0;
    end else begin
      if (grant_valid_i && grant_ready_o) begin
        // Other partitions' commands run between the chunks of a walk, so
        // a resumed step takes its command from the grant again.
        if (grant_i.ctx.valid) begin
          cmd = grant_i.cmd;
          sample_outcome(OUT_RESUMED_WALK);
          probe_seen = 1'b0;
        end else begin
          clear_record();
          cmd = grant_i.cmd;
          first_probe = '0;
        end
      end

      if (wave_valid_o && wave_ready_i) begin
        if (wave_o.probe[0].valid) begin
          probes++;
          probe_id   = wave_id_i;
          probe_seen = 1'b1;
          if (probes == 1) first_probe = wave_o.probe[0];
          for (int s = 0; s < MAX_STAGES; s++) path[s] = '0;
        end
        for (int i = 0; i < WAVE_WRITES; i++) begin
          if (wave_o.ops[i].valid && wave_o.ops[i].op == MNT_READ && wave_o.ops[i].target == TGT_NODE)
          begin
            sibling[wave_o.ops[i].stage]      = wave_o.ops[i].addr;
            sibling_read[wave_o.ops[i].stage] = 1'b1;
          end
        end
      end

      if (probe_seen) begin
        for (int s = 0; s < MAX_STAGES; s++) begin
          if (tap_node_i[0][cmd.family][s].valid && tap_node_i[0][cmd.family][s].wave == probe_id)
          begin
            path[s] = tap_node_i[0][cmd.family][s];
            if (probes == 1) first_path[s] = tap_node_i[0][cmd.family][s];
          end
        end
      end

      if (adm_done_i && adm_rsp_i.ok) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          popped[c] += int'(adm_o.count[c]);
          shadow[c] += int'(adm_o.shadow[c]);
        end
      end

      if (free_valid_o && free_ready_i) freed[free_o.class_id]++;

      if (walk_valid_o && walk_ready_i) walks++;

      if (step_valid_o && !step_o.finished) sample_outcome(OUT_SUSPENDED_WALK);

      if (cpl_valid_o && cpl_ready_i) classify(cpl_o.status);
    end
  end
endmodule

// SCHEDULER
// A chunk that ends its step unfinished is put down to a waiting partition
// when others_wait_o was set at any cycle of the step, else to the bound.
module hem_tb_cov_sched
  import hem_pkg::*;
  import hem_tb_cov_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned P = CFG.partitions
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic         [     P-1:0]             queue_valid_i,
    input logic         [     P-1:0][RING_IDX_W-1:0] cpl_free_i,
    input logic                                  grant_valid_o,
    input logic                                  grant_ready_i,
    input logic                                  step_valid_i,
    input hem_step_t                             step_i,
    input logic                                  others_wait_o,
    input logic                                  fast_forward
);
  typedef enum int {
    SCHED_FAST_FORWARD,
    SCHED_CHUNK_BOUND,
    SCHED_CHUNK_WAITING,
    SCHED_RING_STALL
  } sched_event_e;

  sched_event_e cov_event;
  logic         waited;

  covergroup cg_sched;
    option.per_instance = 1;
    sched_event: coverpoint cov_event {
      bins fast_forward = {SCHED_FAST_FORWARD};
      bins chunk_bound = {SCHED_CHUNK_BOUND};
      bins chunk_waiting = {SCHED_CHUNK_WAITING};
      bins ring_stall = {SCHED_RING_STALL};
    }
  endgroup

  cg_sched sched_cg = new();
  hem_bin_count bin_count = new();

  function automatic string bin_name(int value);
    case (value)
      SCHED_FAST_FORWARD: return "fast_forward";
      SCHED_CHUNK_BOUND: return "chunk_bound";
      SCHED_CHUNK_WAITING: return "chunk_waiting";
      default: return "ring_stall";
    endcase
  endfunction

  initial begin
    for (int value = SCHED_FAST_FORWARD; value <= SCHED_RING_STALL; value++) bin_count.declare({"cg_sched.sched_event.", bin_name(value)});
  end

  final bin_count.print();

  function automatic void sample_event(sched_event_e value);
    cov_event = value;
    sched_cg.sample();
    bin_count.hit({"cg_sched.sched_event.", bin_name(value)});
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      waited = 1'b0;
    end else begin
      if (fast_forward) sample_event(SCHED_FAST_FORWARD);
      for (int p = 0; p < int'(P); p++) begin
        if (queue_valid_i[p] && cpl_free_i[p] == '0) sample_event(SCHED_RING_STALL);
      end
      if (grant_valid_o && grant_ready_i) waited = 1'b0;
      if (others_wait_o) waited = 1'b1;
      if (step_valid_i && !step_i.finished) begin
        sample_event(waited ? SCHED_CHUNK_WAITING : SCHED_CHUNK_BOUND);
      end
    end
  end
endmodule

// ALLOCATOR
module hem_tb_cov_alloc
  import hem_pkg::*;
  import hem_tb_cov_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input logic         clk,
    input logic         rst_n,
    input logic         adm_done_o,
    input hem_adm_rsp_t adm_rsp_o,
    input logic         acct_write_valid_i,
    input logic         acct_write_cap_i,
    input logic         acct_write_done_o,
    input logic         acct_write_refused_o
);
  typedef enum int {
    ALLOC_CAP_EXCEEDED,
    ALLOC_NO_SPACE,
    ALLOC_RESERVATION_REFUSED,
    ALLOC_CAP_WRITE_REFUSED
  } refusal_e;

  refusal_e cov_refusal;
  logic     write_cap;

  covergroup cg_refusal;
    option.per_instance = 1;
    refusal: coverpoint cov_refusal {
      bins cap_exceeded = {ALLOC_CAP_EXCEEDED};
      bins no_space = {ALLOC_NO_SPACE};
      bins reservation_refused = {ALLOC_RESERVATION_REFUSED};
      bins cap_write_refused = {ALLOC_CAP_WRITE_REFUSED};
    }
  endgroup

  cg_refusal refusal_cg = new();
  hem_bin_count bin_count = new();

  function automatic string bin_name(int value);
    case (value)
      ALLOC_CAP_EXCEEDED: return "cap_exceeded";
      ALLOC_NO_SPACE: return "no_space";
      ALLOC_RESERVATION_REFUSED: return "reservation_refused";
      default: return "cap_write_refused";
    endcase
  endfunction

  initial begin
    for (int value = ALLOC_CAP_EXCEEDED; value <= ALLOC_CAP_WRITE_REFUSED; value++) bin_count.declare({"cg_refusal.refusal.", bin_name(value)});
  end

  final bin_count.print();

  function automatic void sample_refusal(refusal_e value);
    cov_refusal = value;
    refusal_cg.sample();
    bin_count.hit({"cg_refusal.refusal.", bin_name(value)});
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      write_cap = 1'b0;
    end else begin
      if (acct_write_valid_i) write_cap = acct_write_cap_i;
      if (adm_done_o && !adm_rsp_o.ok) begin
        if (adm_rsp_o.status == ST_CAP_EXCEEDED) sample_refusal(ALLOC_CAP_EXCEEDED);
        if (adm_rsp_o.status == ST_NO_SPACE) sample_refusal(ALLOC_NO_SPACE);
      end
      if (acct_write_done_o && acct_write_refused_o) begin
        sample_refusal(write_cap ? ALLOC_CAP_WRITE_REFUSED : ALLOC_RESERVATION_REFUSED);
      end
    end
  end
endmodule

// VRF MAP
// The reason of a refusal is judged from the inputs of the cycle the write
// was presented in.
module hem_tb_cov_map
  import hem_pkg::*;
  import hem_tb_cov_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned P = CFG.partitions
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input hem_map_req_t                                 map_wr_i,
    input hem_map_rsp_t                                 map_wr_o,
    input hem_vrf_use_t [P-1:0][CFG.queue_depth-1:0]   queue_vrf_i,
    input hem_vrf_use_t [P-1:0]                         suspended_vrf_i,
    input hem_vrf_use_t                                 engine_vrf_i
);
  typedef enum int {
    MAP_TAKEN,
    MAP_REFUSED_ROUTES,
    MAP_REFUSED_QUEUED,
    MAP_REFUSED_SUSPENDED,
    MAP_REFUSED_RUNNING,
    MAP_REFUSED_RANGE
  } map_result_e;

  map_result_e cov_result;
  map_result_e reason;

  covergroup cg_map;
    option.per_instance = 1;
    map_result: coverpoint cov_result {
      bins taken = {MAP_TAKEN};
      bins refused_routes = {MAP_REFUSED_ROUTES};
      bins refused_queued = {MAP_REFUSED_QUEUED};
      bins refused_suspended = {MAP_REFUSED_SUSPENDED};
      bins refused_running = {MAP_REFUSED_RUNNING};
      bins refused_range = {MAP_REFUSED_RANGE};
    }
  endgroup

  cg_map map_cg = new();
  hem_bin_count bin_count = new();

  function automatic string bin_name(int value);
    case (value)
      MAP_TAKEN: return "taken";
      MAP_REFUSED_ROUTES: return "refused_routes";
      MAP_REFUSED_QUEUED: return "refused_queued";
      MAP_REFUSED_SUSPENDED: return "refused_suspended";
      MAP_REFUSED_RUNNING: return "refused_running";
      default: return "refused_range";
    endcase
  endfunction

  initial begin
    for (int value = MAP_TAKEN; value <= MAP_REFUSED_RANGE; value++) bin_count.declare({"cg_map.map_result.", bin_name(value)});
  end

  final bin_count.print();

  always @(posedge clk) begin
    if (!rst_n) begin
      reason = MAP_REFUSED_ROUTES;
    end else begin
      if (map_wr_i.valid) begin
        reason = MAP_REFUSED_ROUTES;
        for (int p = 0; p < int'(P); p++) begin
          for (int q = 0; q < int'(CFG.queue_depth); q++) begin
            if (queue_vrf_i[p][q].valid && queue_vrf_i[p][q].vrf == map_wr_i.vrf) begin
              reason = MAP_REFUSED_QUEUED;
            end
          end
          if (suspended_vrf_i[p].valid && suspended_vrf_i[p].vrf == map_wr_i.vrf) begin
            reason = MAP_REFUSED_SUSPENDED;
          end
        end
        if (engine_vrf_i.valid && engine_vrf_i.vrf == map_wr_i.vrf) reason = MAP_REFUSED_RUNNING;
        if (int'(map_wr_i.vrf) >= int'(CFG.vrfs) || int'(map_wr_i.partition) >= int'(P)) begin
          reason = MAP_REFUSED_RANGE;
        end
      end
      if (map_wr_o.valid) begin
        cov_result = map_wr_o.ok ? MAP_TAKEN : reason;
        map_cg.sample();
        bin_count.hit({"cg_map.map_result.", bin_name(cov_result)});
      end
    end
  end
endmodule

// SCRUBBER
// A repair is a write-back wave taken from the scrubber.
module hem_tb_cov_scrub
  import hem_pkg::*;
  import hem_tb_cov_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned STAT_W = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic              scrub_valid_o,
    input logic              scrub_ready_i,
    input hem_wave_t         scrub_wave_o,
    input logic [STAT_W-1:0] uncorrectable_o,
    input logic [STAT_W-1:0] dropped_o,
    input logic [STAT_W-1:0] lost_o
);
  typedef enum int {
    SCRUB_REPAIR_NODE,
    SCRUB_REPAIR_ROOT,
    SCRUB_REPAIR_DEFAULT,
    SCRUB_UNCORRECTABLE,
    SCRUB_DROPPED,
    SCRUB_LOST
  } scrub_event_e;

  scrub_event_e      cov_event;
  logic [STAT_W-1:0] uncorrectable_q;
  logic [STAT_W-1:0] dropped_q;
  logic [STAT_W-1:0] lost_q;

  covergroup cg_scrub;
    option.per_instance = 1;
    scrub_event: coverpoint cov_event {
      bins repair_node = {SCRUB_REPAIR_NODE};
      bins repair_root = {SCRUB_REPAIR_ROOT};
      bins repair_default = {SCRUB_REPAIR_DEFAULT};
      bins uncorrectable = {SCRUB_UNCORRECTABLE};
      bins dropped = {SCRUB_DROPPED};
      bins lost = {SCRUB_LOST};
    }
  endgroup

  cg_scrub scrub_cg = new();
  hem_bin_count bin_count = new();

  function automatic string bin_name(int value);
    case (value)
      SCRUB_REPAIR_NODE: return "repair_node";
      SCRUB_REPAIR_ROOT: return "repair_root";
      SCRUB_REPAIR_DEFAULT: return "repair_default";
      SCRUB_UNCORRECTABLE: return "uncorrectable";
      SCRUB_DROPPED: return "dropped";
      default: return "lost";
    endcase
  endfunction

  initial begin
    for (int value = SCRUB_REPAIR_NODE; value <= SCRUB_LOST; value++) bin_count.declare({"cg_scrub.scrub_event.", bin_name(value)});
  end

  final bin_count.print();

  function automatic void sample_event(scrub_event_e value);
    cov_event = value;
    scrub_cg.sample();
    bin_count.hit({"cg_scrub.scrub_event.", bin_name(value)});
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      uncorrectable_q = '0;
      dropped_q = '0;
      lost_q = '0;
    end else begin
      if (scrub_valid_o && scrub_ready_i) begin
        for (int i = 0; i < WAVE_WRITES; i++) begin
          if (scrub_wave_o.ops[i].valid && scrub_wave_o.ops[i].op == MNT_WRITE) begin
            case (scrub_wave_o.ops[i].target)
              TGT_NODE: sample_event(SCRUB_REPAIR_NODE);
              TGT_ROOT: sample_event(SCRUB_REPAIR_ROOT);
              TGT_DEFAULT: sample_event(SCRUB_REPAIR_DEFAULT);
              default: ;
            endcase
          end
        end
      end
      if (uncorrectable_o > uncorrectable_q) sample_event(SCRUB_UNCORRECTABLE);
      if (dropped_o > dropped_q) sample_event(SCRUB_DROPPED);
      if (lost_o > lost_q) sample_event(SCRUB_LOST);
      uncorrectable_q = uncorrectable_o;
      dropped_q = dropped_o;
      lost_q = lost_o;
    end
  end
endmodule

// ECC EVENTS
// The overflow table carries no check bits, so its memory kind has no event
// source and stays in the bins to be reported as unreachable.
module hem_tb_cov_ecc
  import hem_pkg::*;
  import hem_tb_cov_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input hem_ecc_event_t [1:0][ECC_EVENTS-1:0] event_i
);
  typedef enum int {
    KIND_LEVEL,
    KIND_ROOT,
    KIND_DEFAULT,
    KIND_OVERFLOW
  } kind_e;

  kind_e    cov_kind;
  logic     cov_replica;
  hem_ecc_e cov_ecc;

  covergroup cg_ecc;
    option.per_instance = 1;
    kind: coverpoint cov_kind {
      bins level = {KIND_LEVEL};
      bins root = {KIND_ROOT};
      bins default_table = {KIND_DEFAULT};
      bins overflow = {KIND_OVERFLOW};
    }
    replica: coverpoint cov_replica {bins replica0 = {1'b0}; bins replica1 = {1'b1};}
    outcome: coverpoint cov_ecc {
      bins corrected = {ECC_CORRECTED}; bins uncorrectable = {ECC_UNCORRECTABLE};
    }
    kind_replica_outcome: cross kind, replica, outcome;
  endgroup

  cg_ecc        ecc_cg = new();
  hem_bin_count bin_count = new();

  function automatic string kind_name(int kind);
    case (kind)
      KIND_LEVEL: return "level";
      KIND_ROOT: return "root";
      KIND_DEFAULT: return "default_table";
      default: return "overflow";
    endcase
  endfunction

  function automatic string ecc_name(hem_ecc_e ecc);
    return ecc == ECC_CORRECTED ? "corrected" : "uncorrectable";
  endfunction

  initial begin
    for (int kind = KIND_LEVEL; kind <= KIND_OVERFLOW; kind++) begin
      bin_count.declare({"cg_ecc.kind.", kind_name(kind)});
      for (int replica = 0; replica < 2; replica++) begin
        for (int ecc = int'(ECC_CORRECTED); ecc <= int'(ECC_UNCORRECTABLE); ecc++) begin
          bin_count.declare({"cg_ecc.kind_replica_outcome.", kind_name(kind), "_x_replica",
                        replica[0] ? "1" : "0", "_x_", ecc_name(hem_ecc_e'(ecc))});
        end
      end
    end
    bin_count.declare("cg_ecc.replica.replica0");
    bin_count.declare("cg_ecc.replica.replica1");
    bin_count.declare("cg_ecc.outcome.corrected");
    bin_count.declare("cg_ecc.outcome.uncorrectable");
  end

  final bin_count.print();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < 2; r++) begin
        for (int e = 0; e < ECC_EVENTS; e++) begin
          if (event_i[r][e].valid && event_i[r][e].ecc != ECC_CLEAN) begin
            cov_kind = e == ECC_EVENT_ROOT ? KIND_ROOT : e == ECC_EVENT_DEFAULT ? KIND_DEFAULT :
                KIND_LEVEL;
            cov_replica = r[0];
            cov_ecc = event_i[r][e].ecc;
            ecc_cg.sample();
            bin_count.hit({"cg_ecc.kind.", kind_name(cov_kind)});
            bin_count.hit({"cg_ecc.replica.replica", r[0] ? "1" : "0"});
            bin_count.hit({"cg_ecc.outcome.", ecc_name(cov_ecc)});
            bin_count.hit({"cg_ecc.kind_replica_outcome.", kind_name(cov_kind), "_x_replica",
                      r[0] ? "1" : "0", "_x_", ecc_name(cov_ecc)});
          end
        end
      end
    end
  end
endmodule

// HOOKUP
bind hem_tree_engine hem_tb_cov_engine #(.CFG(CFG)) u_cov_engine (.*);
bind hem_sched hem_tb_cov_sched #(.CFG(CFG)) u_cov_sched (
    .fast_forward(start_fast_forward),
    .*
);
bind hem_alloc hem_tb_cov_alloc #(.CFG(CFG)) u_cov_alloc (.*);
bind hem_vrf_map hem_tb_cov_map #(.CFG(CFG)) u_cov_map (.*);
bind hem_scrub hem_tb_cov_scrub #(.CFG(CFG)) u_cov_scrub (.*);
bind hem_ecc_log hem_tb_cov_ecc u_cov_ecc (.*);
