// Shared types, formats and configurations of the Hematite-LPM engine.
package hem_pkg;

  // FORMAT WIDTHS
  // The proof builds define HEM_PROOF_WIDTHS, which cuts every record to the
  // bits that HEM_CFG_PROOF uses. Only that configuration fits these widths.
`ifdef HEM_PROOF_WIDTHS
  localparam int unsigned TAG_W = 1;
  localparam int unsigned VRF_W = 2;
  localparam int unsigned KEY_W = 16;
  localparam int unsigned ADDR_W = 8;
  localparam int unsigned CODE_W = 4;
  localparam int unsigned LEN_W = 5;
  localparam int unsigned NH_W = 2;
  localparam int unsigned PTR_W = 4;
  localparam int unsigned ALLOC_WORD_W = 4;
  localparam int unsigned MAX_STAGES = 2;
  localparam int unsigned STAGE_W = 1;
  localparam int unsigned MAX_ENTRIES = 2;
  localparam int unsigned MAX_CHILDREN = 3;
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned PART_W = 1;
  localparam int unsigned MAX_PARTITIONS = 2;
  localparam int unsigned OVF_IDX_W = 2;
  localparam int unsigned COOKIE_W = 1;
  localparam int unsigned STATUS_W = 8;
  localparam int unsigned FRAMES_W = 3;
  localparam int unsigned CHUNK_W = 3;
  localparam int unsigned WEIGHT_W = 3;
`else
  localparam int unsigned TAG_W = 16;
  localparam int unsigned VRF_W = 12;
  localparam int unsigned KEY_W = 128;  // request key, both families
  localparam int unsigned ADDR_W = 64;  // tree endpoint, widest family
  localparam int unsigned CODE_W = 7;  // entry code and tree route length
  localparam int unsigned LEN_W = 8;  // route length at the ports (0..128)
  localparam int unsigned NH_W = 20;
  localparam int unsigned PTR_W = 17;  // widest node pointer of any configuration
  localparam int unsigned ALLOC_WORD_W = 17;  // allocator word counts and account fields
  localparam int unsigned MAX_STAGES = 8;
  localparam int unsigned STAGE_W = 3;
  localparam int unsigned MAX_ENTRIES = 15;
  localparam int unsigned MAX_CHILDREN = 16;
  localparam int unsigned COUNT_W = 4;  // entries in a node
  localparam int unsigned PART_W = 4;
  localparam int unsigned MAX_PARTITIONS = 16;
  localparam int unsigned OVF_IDX_W = 9;
  localparam int unsigned COOKIE_W = 64;
  localparam int unsigned STATUS_W = 8;
  // The longest step holds the engine for max(B + 84, 124) = 339 frames at
  // B = 255, and for at most 427 with the probes and reads made again around
  // uncorrectable words. At SCRUB_PERIOD = 2 or more the scrubber has one
  // frame in two outside its write-backs, and each write-back follows a read
  // in such a frame or an idle one, so a step stays within 4 * 427 + 4 =
  // 1,712 frames. SCRUB_PERIOD = 1 can starve the engine for a whole node
  // memory, so the count still saturates.
  localparam int unsigned FRAMES_W = 12;  // engine frames charged for one step
  localparam int unsigned CHUNK_W = 8;  // WALK_CHUNK.FRAMES
  localparam int unsigned WEIGHT_W = 8;
`endif
  localparam int unsigned WAVE_ID_W = 2;  // tells apart the waves in flight

  // FAMILIES
  localparam logic FAM_V4 = 1'b0;
  localparam logic FAM_V6 = 1'b1;

  // CONFIGURATION
  localparam int unsigned CFG_STAGES = 8;  // stage depths a configuration lists

  typedef struct packed {
    int unsigned key_w4;  // IPv4 tree key bits, taken from key[key_w4-1:0]
    int unsigned key_w6;  // IPv6 tree key bits, taken from the top of key
    int unsigned ovf_key_w;  // IPv6 overflow key bits, taken from the top of key
    int unsigned fanout4;
    int unsigned fanout6;
    int unsigned levels4;
    int unsigned levels6;
    int unsigned stages;
    int unsigned vrfs;
    int unsigned partitions;
    int unsigned ovf_entries;
    int unsigned frame_len;
    int unsigned queue_depth;  // commands per partition queue
    int unsigned counter_w;
    int unsigned ptr_w;  // node pointer bits used, at most PTR_W
    logic [CFG_STAGES-1:0][31:0] depth4;  // IPv4 words per stage, 0 where unused
    logic [CFG_STAGES-1:0][31:0] depth6;  // IPv6 words per stage
    int unsigned weight_w;  // weight bits the scheduler holds, at most WEIGHT_W
    int unsigned frames_w;  // step frame bits the scheduler charges, at most FRAMES_W
  } hem_cfg_t;

  // Class depths hold the stated routes in the worst spread over every VRF.
  // A level k above the leaves holds at most N / ((m+1)^(k+1) - 1) non-root
  // nodes for N entries and a minimum fill of m, plus one root per VRF and
  // the two-word maintenance reserve.
  localparam hem_cfg_t HEM_CFG_FULL = '{
      key_w4: 32,
      key_w6: 64,
      ovf_key_w: 128,
      fanout4: 16,
      fanout6: 8,
      levels4: 6,
      levels6: 8,
      stages: 8,
      vrfs: 4096,
      partitions: 16,
      ovf_entries: 512,
      frame_len: 10,
      queue_depth: 8,
      counter_w: 48,
      ptr_w: 17,
      depth4: {32'd78996, 32'd12420, 32'd5124, 32'd4226, 32'd4114, 32'd4100, 32'd0, 32'd0},
      depth6: {
        32'd47788, 32'd12836, 32'd6178, 32'd4612, 32'd4226, 32'd4130, 32'd4106, 32'd4100
      },
      weight_w: WEIGHT_W,
      frames_w: FRAMES_W
  };

  // Holds a 32K-prefix table per family in one VRF.
  localparam hem_cfg_t HEM_CFG_REDUCED = '{
      key_w4: 32,
      key_w6: 64,
      ovf_key_w: 128,
      fanout4: 16,
      fanout6: 8,
      levels4: 6,
      levels6: 8,
      stages: 8,
      vrfs: 256,
      partitions: 4,
      ovf_entries: 64,  // a full-size table alone is too large to lay out
      frame_len: 10,
      queue_depth: 8,
      counter_w: 48,
      ptr_w: 15,
      depth4: {32'd9620, 32'd1298, 32'd386, 32'd274, 32'd260, 32'd258, 32'd0, 32'd0},
      depth6: {32'd22103, 32'd4627, 32'd1298, 32'd515, 32'd322, 32'd274, 32'd262, 32'd259},
      weight_w: WEIGHT_W,
      frames_w: FRAMES_W
  };

  // Proof size: 8-bit keys, fan-out 3, two levels, four VRFs.
  localparam hem_cfg_t HEM_CFG_PROOF = '{
      key_w4: 8,
      key_w6: 8,
      ovf_key_w: 16,
      fanout4: 3,
      fanout6: 3,
      levels4: 2,
      levels6: 2,
      stages: 2,
      vrfs: 4,
      partitions: 2,
      ovf_entries: 4,
      frame_len: 10,
      queue_depth: 2,
      counter_w: 8,
      ptr_w: 4,
      depth4: {32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd12, 32'd6},
      depth6: {32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd12, 32'd6},
      weight_w: 3,
      frames_w: 3
  };

  // LANE TIMING
  // Cycles are counted from the cycle in which a request is accepted (or the
  // bubble of slot 0 is taken). A memory is read or written in the cycle given
  // by its offset, so the bubble reaches it there: that cycle is its
  // maintenance slot.
  localparam int unsigned OFF_ROOT = 1;  // root table read
  localparam int unsigned OFF_OVF = 1;  // overflow entries sampled by the compare
  localparam int unsigned OFF_STAGE0 = 3;  // stage 0 memory read
  localparam int unsigned STAGE_CYCLES = 3;
  localparam int unsigned OVF_CYCLES = 4;  // overflow result valid at OFF_OVF + OVF_CYCLES
  localparam int unsigned RESULT_CYCLES = 3;

  function automatic int unsigned off_stage(int unsigned stage);
    return OFF_STAGE0 + STAGE_CYCLES * stage;
  endfunction

  // Default table read, one cycle before the last stage's output register.
  function automatic int unsigned off_default(hem_cfg_t cfg);
    return OFF_STAGE0 + STAGE_CYCLES * cfg.stages - 1;
  endfunction

  // Response valid this many cycles after the accept cycle.
  function automatic int unsigned lookup_latency(hem_cfg_t cfg);
    return OFF_STAGE0 + STAGE_CYCLES * cfg.stages + RESULT_CYCLES;
  endfunction

  // GEOMETRY
  function automatic int unsigned fanout(hem_cfg_t cfg, logic family);
    return family ? cfg.fanout6 : cfg.fanout4;
  endfunction

  function automatic int unsigned max_entries(hem_cfg_t cfg, logic family);
    return fanout(cfg, family) - 1;
  endfunction

  // Minimum entries of a non-root node: ceil(F/2) - 1.
  function automatic int unsigned min_entries(hem_cfg_t cfg, logic family);
    return (fanout(cfg, family) + 1) / 2 - 1;
  endfunction

  function automatic int unsigned key_width(hem_cfg_t cfg, logic family);
    return family ? cfg.key_w6 : cfg.key_w4;
  endfunction

  // Request key of a tree address: IPv6 fills the top of the key, IPv4 the
  // bottom.
  function automatic logic [KEY_W-1:0] request_key(hem_cfg_t cfg, logic family,
                                                  logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] bits;
    bits = addr & ~({ADDR_W{1'b1}} << key_width(cfg, family));
    return family ? KEY_W'(bits) << (KEY_W - key_width(cfg, family)) : KEY_W'(bits);
  endfunction

  function automatic int unsigned levels(hem_cfg_t cfg, logic family);
    return family ? cfg.levels6 : cfg.levels4;
  endfunction

  // First stage with a memory of the family. Leaves sit in the last stage.
  function automatic int unsigned first_stage(hem_cfg_t cfg, logic family);
    return cfg.stages - levels(cfg, family);
  endfunction

  function automatic bit has_memory(hem_cfg_t cfg, logic family, int unsigned stage);
    return stage >= first_stage(cfg, family) && stage < cfg.stages;
  endfunction

  function automatic int unsigned depth(hem_cfg_t cfg, logic family, int unsigned stage);
    return family ? cfg.depth6[stage] : cfg.depth4[stage];
  endfunction

  // NODE CLASSES
  // One class per family and stage with a memory, and one for the overflow
  // table. Classes 0..7 are IPv6 stages 0..7, classes 8..15 are IPv4 stages
  // 0..7 (only stages with a memory are used) and class 16 is the overflow.
`ifdef HEM_PROOF_WIDTHS
  localparam int unsigned NUM_CLASSES = 2 * MAX_STAGES + 1;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned CLASS_OVF = 2 * MAX_STAGES;
`else
  localparam int unsigned NUM_CLASSES = 17;
  localparam int unsigned CLASS_W = 5;
  localparam int unsigned CLASS_OVF = 16;
`endif

  function automatic int unsigned class_of(logic family, int unsigned stage);
    return family ? stage : MAX_STAGES + stage;
  endfunction

  // ENTRIES AND NODES
  typedef struct packed {
    logic [CODE_W-1:0] len;  // 0 when no tree route covers the interval
    logic [NH_W-1:0]   next_hop;
  } hem_value_t;

  localparam int unsigned VALUE_W = $bits(hem_value_t);

  // code L in 1..W starts the route addr/L. code 0 is the boundary at the end
  // of one or more routes plus one, and aux then holds how many routes end
  // there. For a start entry aux holds the covering route.
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [CODE_W-1:0] code;
    hem_value_t        value;
    hem_value_t        aux;
  } hem_entry_t;

  localparam int unsigned ENTRY_W = $bits(hem_entry_t);

  // Entries 0..count-1 are valid and ascend by {addr, code}. Child i holds the
  // keys between entry i-1 and entry i. Leaves carry no children.
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    hem_entry_t [MAX_ENTRIES-1:0] entries;
    logic [MAX_CHILDREN-1:0][PTR_W-1:0] children;
  } hem_node_t;

  localparam int unsigned NODE_W = $bits(hem_node_t);

  // Number of valid entries not above {key, code}. A lookup uses the greatest
  // code so that it lands after every entry at its own address.
  function automatic logic [COUNT_W:0] node_rank(hem_node_t node, logic [ADDR_W-1:0] key,
                                                 logic [CODE_W-1:0] code);
    logic [COUNT_W:0] rank;
    rank = '0;
    for (int unsigned i = 0; i < MAX_ENTRIES; i++) begin
      if (i < node.count && {node.entries[i].addr, node.entries[i].code} <= {key, code}) begin
        rank = rank + 1'b1;
      end
    end
    return rank;
  endfunction

  // Outcome of the SECDED check of one stored word.
  typedef enum logic [1:0] {
    ECC_CLEAN         = 2'd0,
    ECC_CORRECTED     = 2'd1,
    ECC_UNCORRECTABLE = 2'd2
  } hem_ecc_e;

  // SECDED CODE
  // Extended Hamming code with even parity. Data bit i sits at code position
  // secded_data_pos(i), the check bits at the powers of two, and the overall
  // parity bit above them. An all-zero granule has all-zero check bits.
  localparam int unsigned SECDED_GRANULE_W = 128;
  localparam int unsigned SECDED_HAMMING_MAX = 16;

  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned hamming;
    hamming = 0;
    for (int unsigned r = SECDED_HAMMING_MAX; r >= 1; r--) begin
      if ((32'd1 << r) >= data_w + r + 1) hamming = r;
    end
    return hamming + 1;
  endfunction

  function automatic int unsigned secded_data_pos(int unsigned index);
    int unsigned pos;
    pos = index + 1;
    for (int unsigned k = 0; k < SECDED_HAMMING_MAX; k++) begin
      if ((32'd1 << k) <= pos) pos = pos + 1;
    end
    return pos;
  endfunction

  // Data bits of a granule that feed Hamming check bit k.
  function automatic logic [SECDED_GRANULE_W-1:0] secded_mask(int unsigned data_w, int unsigned k);
    logic [SECDED_GRANULE_W-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < SECDED_GRANULE_W; i++) begin
      if (i < data_w && ((secded_data_pos(i) >> k) & 1) != 0) mask[i] = 1'b1;
    end
    return mask;
  endfunction

  // A word wider than one granule is cut into granules of SECDED_GRANULE_W
  // bits from bit 0 up, the last one holding the rest. The check bits of
  // granule g follow the data, those of granule 0 lowest.
  function automatic int unsigned secded_granules(int unsigned width);
    return (width + SECDED_GRANULE_W - 1) / SECDED_GRANULE_W;
  endfunction

  function automatic int unsigned secded_granule_w(int unsigned width, int unsigned granule);
    return (granule + 1 < secded_granules(width)) ? SECDED_GRANULE_W :
        width - granule * SECDED_GRANULE_W;
  endfunction

  function automatic int unsigned secded_word_check_w(int unsigned width);
    return (secded_granules(width) - 1) * secded_check_w(SECDED_GRANULE_W) +
        secded_check_w(secded_granule_w(width, secded_granules(width) - 1));
  endfunction

  localparam int unsigned SECDED_SYND_W = secded_check_w(SECDED_GRANULE_W);
  localparam int unsigned SECDED_GRANULE_IDX_W = 5;  // granule index in the error log

  // Syndrome of a narrower granule in the log format: the overall parity
  // mismatch in the top bit and the code position below it.
  function automatic logic [SECDED_SYND_W-1:0] secded_log_syndrome(
      logic [SECDED_SYND_W-1:0] syndrome, int unsigned check_w);
    logic [SECDED_SYND_W-1:0] result;
    result = syndrome & SECDED_SYND_W'((32'd1 << (check_w - 1)) - 1);
    result[SECDED_SYND_W-1] = syndrome[check_w-1];
    return result;
  endfunction

  // ECC events of one lane, one per level stage, then the root and the default
  // table. The source is the node class of a level memory or one of the two
  // table codes below, and the word is the pointer or the {family, vrf} index.
  localparam int unsigned ECC_EVENTS = MAX_STAGES + 2;
  localparam int unsigned ECC_EVENT_ROOT = MAX_STAGES;
  localparam int unsigned ECC_EVENT_DEFAULT = MAX_STAGES + 1;
`ifdef HEM_PROOF_WIDTHS
  localparam logic [CLASS_W-1:0] ECC_SRC_ROOT = CLASS_W'(NUM_CLASSES);
  localparam logic [CLASS_W-1:0] ECC_SRC_DEFAULT = CLASS_W'(NUM_CLASSES + 1);
`else
  localparam logic [CLASS_W-1:0] ECC_SRC_ROOT = 5'd17;
  localparam logic [CLASS_W-1:0] ECC_SRC_DEFAULT = 5'd18;
`endif

  typedef struct packed {
    logic                                valid;
    hem_ecc_e                            ecc;
    logic [CLASS_W-1:0]                  source;
    logic [PTR_W-1:0]                    word;
    logic [SECDED_GRANULE_IDX_W-1:0]     granule;
    logic [SECDED_SYND_W-1:0]            syndrome;
  } hem_ecc_event_t;

  // Lookup-path error log. The replica is the lane that read the word.
  localparam int unsigned ECC_COUNT_W = 32;

  typedef struct packed {
    logic                                valid;
    logic                                overflow;  // more errors after the logged one
    logic                                replica;
    logic [CLASS_W-1:0]                  source;
    logic [PTR_W-1:0]                    word;
    logic [SECDED_GRANULE_IDX_W-1:0]     granule;
    logic [SECDED_SYND_W-1:0]            syndrome;
  } hem_ecc_log_t;

  // ROOT, DEFAULT AND OVERFLOW RECORDS
  typedef struct packed {
    logic               valid;
    logic [STAGE_W-1:0] stage;  // stage that holds the root node
    logic [PTR_W-1:0]   ptr;
  } hem_root_t;

  typedef struct packed {
    logic            valid;
    logic [NH_W-1:0] next_hop;
  } hem_default_t;

  // IPv6 routes /65 to /128. The prefix is left aligned in the 128-bit key.
  typedef struct packed {
    logic             valid;
    logic [VRF_W-1:0] vrf;
    logic [KEY_W-1:0] prefix;
    logic [LEN_W-1:0] len;
    logic [NH_W-1:0]  next_hop;
  } hem_ovf_entry_t;

  typedef struct packed {
    logic             hit;
    logic [LEN_W-1:0] len;
    logic [NH_W-1:0]  next_hop;
  } hem_ovf_result_t;

  // LOOKUP PORTS
  typedef enum logic [1:0] {
    RSP_MISS    = 2'd0,
    RSP_HIT     = 2'd1,
    RSP_DEFAULT = 2'd2,
    RSP_ERROR   = 2'd3
  } hem_rsp_status_e;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [VRF_W-1:0] vrf;
    logic             family;
    logic [KEY_W-1:0] key;  // IPv4 in key[31:0], IPv6 as the full address
  } hem_req_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    hem_rsp_status_e  status;
    logic [LEN_W-1:0] length;
    logic [NH_W-1:0]  next_hop;
  } hem_rsp_t;

  // LANE PIPELINE RECORD
  // A probe rides the bubble of slot 0 and searches with the full {addr, code}
  // key. It never produces a response.
  typedef struct packed {
    logic               valid;  // lookup
    logic               probe;
    logic               sibling;  // probe takes the neighbouring child above the leaf
    logic [WAVE_ID_W-1:0] wave;  // wave of the bubble, kept with or without a probe
    logic [VRF_W-1:0]   vrf;
    logic               family;
    logic [ADDR_W-1:0]  key;  // tree key, right aligned
    logic [CODE_W-1:0]  code;  // all ones for a lookup
    logic               root_valid;
    logic [STAGE_W-1:0] root_stage;
    logic [PTR_W-1:0]   ptr;  // node to read at the next stage with a read
    logic               cand_valid;
    hem_value_t         cand;
    logic               error;
  } hem_pipe_t;

  // MAINTENANCE ACCESS
  // A maintenance operation is presented to a memory only in the cycle of its
  // maintenance slot, or at any time while init runs. A write goes to both
  // replicas in the same cycle. A read returns each replica's word on its own
  // lane's tap one cycle later.
  typedef enum logic [1:0] {
    MNT_NONE  = 2'd0,
    MNT_READ  = 2'd1,
    MNT_WRITE = 2'd2
  } hem_mnt_op_e;

  typedef struct packed {
    hem_mnt_op_e      op;
    logic [PTR_W-1:0] addr;
    hem_node_t        node;
  } hem_mnt_node_t;

  typedef struct packed {
    hem_mnt_op_e      op;
    logic             family;
    logic [VRF_W-1:0] vrf;
    hem_root_t        root;
  } hem_mnt_root_t;

  typedef struct packed {
    hem_mnt_op_e      op;
    logic             family;
    logic [VRF_W-1:0] vrf;
    hem_default_t     dflt;
  } hem_mnt_default_t;

  typedef struct packed {
    logic                 write;
    logic [OVF_IDX_W-1:0] index;
    hem_ovf_entry_t       entry;
  } hem_mnt_ovf_t;

  // A tap shows a word read by a probe or a maintenance read, after
  // correction, with the wave of the bubble that read it.
  typedef struct packed {
    logic                 valid;
    logic [WAVE_ID_W-1:0] wave;
    hem_ecc_e             ecc;
    logic [PTR_W-1:0]     ptr;
    hem_node_t            node;
  } hem_tap_node_t;

  typedef struct packed {
    logic                 valid;
    logic [WAVE_ID_W-1:0] wave;
    hem_ecc_e             ecc;
    hem_root_t            root;
  } hem_tap_root_t;

  typedef struct packed {
    logic                 valid;
    logic [WAVE_ID_W-1:0] wave;
    hem_ecc_e             ecc;
    hem_default_t         dflt;
  } hem_tap_default_t;

  // Probe injected in the bubble of slot 0, one per lane. The wave is given
  // in every slot-0 cycle, with or without a probe. A sibling probe follows
  // its key down to the level above the leaves and there takes the child to
  // the right of the selected one, or to its left when the selected child is
  // the last. Its leaf tap then shows that sibling, and its response is void.
  typedef struct packed {
    logic              valid;
    logic              sibling;
    logic [WAVE_ID_W-1:0] wave;
    logic [VRF_W-1:0]  vrf;
    logic              family;
    logic [KEY_W-1:0]  key;  // same alignment as a request key
    logic [CODE_W-1:0] code;
  } hem_probe_t;

  // Probe leaving the last stage: the greatest entry not above its key.
  typedef struct packed {
    logic       valid;
    logic [WAVE_ID_W-1:0] wave;
    logic       root_valid;
    logic       cand_valid;
    hem_value_t cand;
    logic       error;
  } hem_probe_rsp_t;

  // Exact-match search of the overflow table in the bubble.
  typedef struct packed {
    logic             valid;
    logic [WAVE_ID_W-1:0] wave;
    logic [VRF_W-1:0] vrf;
    logic [KEY_W-1:0] prefix;
    logic [LEN_W-1:0] len;
  } hem_ovf_probe_t;

  typedef struct packed {
    logic                 valid;
    logic [WAVE_ID_W-1:0] wave;
    logic                 hit;
    logic [OVF_IDX_W-1:0] index;
    hem_ovf_entry_t       entry;
  } hem_ovf_probe_rsp_t;

  // Overflow compare query of one lane, from its accept register.
  typedef struct packed {
    logic             valid;
    logic [VRF_W-1:0] vrf;
    logic [KEY_W-1:0] key;
  } hem_ovf_query_t;

  // WAVES
  // The update side hands the maintenance sequencer one wave at a time. Its
  // operations are applied as one bubble passes each memory, so every lookup
  // sees all of them or none.
  localparam int unsigned WAVE_WRITES = 3;

  typedef enum logic [1:0] {
    TGT_NODE    = 2'd0,
    TGT_ROOT    = 2'd1,
    TGT_DEFAULT = 2'd2,
    TGT_OVF     = 2'd3
  } hem_target_e;

  typedef struct packed {
    logic               valid;
    hem_mnt_op_e        op;  // MNT_READ for nodes, root and default table
    hem_target_e        target;
    logic               family;
    logic [STAGE_W-1:0] stage;
    logic [PTR_W-1:0]   addr;  // node pointer, VRF or overflow index
    hem_node_t          node;
    hem_root_t          root;
    hem_default_t       dflt;
    hem_ovf_entry_t     ovf;
  } hem_wave_op_t;

  typedef struct packed {
    hem_probe_t [1:0]                 probe;  // lane 0 and lane 1
    hem_ovf_probe_t                   ovf_probe;
    hem_wave_op_t [WAVE_WRITES-1:0]   ops;
  } hem_wave_t;

  // HOST COMMANDS
  typedef enum logic [3:0] {
    OP_NOP    = 4'd0,
    OP_INSERT = 4'd1,
    OP_DELETE = 4'd2
  } hem_opcode_e;

  // 32 bytes in host memory, byte 0 in bits [7:0].
  typedef struct packed {
    logic [COOKIE_W-1:0] cookie;  // bytes 24..31
    hem_opcode_e         opcode;  // byte 23 [7:4]
    logic [2:0]          rsvd2;
    logic                family;  // byte 23 [0]
    logic [LEN_W-1:0]    len;  // byte 22
    logic [3:0]          rsvd1;
    logic [VRF_W-1:0]    vrf;  // bytes 20..21
    logic [11:0]         rsvd0;
    logic [NH_W-1:0]     next_hop;  // bytes 16..19
    logic [KEY_W-1:0]    prefix;  // bytes 0..15, same alignment as a request key
  } hem_cmd_t;

  typedef enum logic [STATUS_W-1:0] {
    ST_SUCCESS      = 8'd0,
    ST_NOT_FOUND    = 8'd1,
    ST_CAP_EXCEEDED = 8'd2,
    ST_NO_SPACE     = 8'd3,
    ST_TREE_FULL    = 8'd4,
    ST_OVF_FULL     = 8'd5,
    ST_BAD_CMD      = 8'd6,
    ST_ECC_ERROR    = 8'd7,
    ST_PARTIAL      = 8'd8,
    ST_UNSUPPORTED  = 8'd9
  } hem_status_e;

  // 16 bytes in host memory. The phase bit flips on every pass over the ring.
  typedef struct packed {
    logic                phase;  // byte 15 [7]
    logic [46:0]         rsvd;
    logic [7:0]          partition;  // byte 9
    hem_status_e         status;  // byte 8
    logic [COOKIE_W-1:0] cookie;  // bytes 0..7
  } hem_cpl_t;

  // UPDATE SIDE RECORDS
  // Walk cursor of a suspended command, kept per partition by the scheduler.
  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] next_key;
    logic [7:0]        phase;  // engine-defined step of the command
    hem_value_t        value;  // value the walk writes
  } hem_ctx_t;

  // RANGE WALK
  // A walk visits every node holding an entry with its address in [from, to].
  // A value whose length is below len (below set) or equal to len (below
  // clear) takes the new value. So does the covering value of a start entry
  // with its code above len. Rewrites are idempotent, so a node may be
  // visited again after a resume.
  typedef struct packed {
    logic [VRF_W-1:0]    vrf;
    logic                family;
    logic [ADDR_W-1:0]   from;
    logic [ADDR_W-1:0]   to;  // inclusive
    logic                below;
    logic [CODE_W-1:0]   len;
    hem_value_t          value;
    logic [FRAMES_W-1:0] frames;  // frames the step has already held the engine
  } hem_walk_req_t;

  typedef struct packed {
    logic                finished;  // every node of the range visited
    logic                wrote;  // at least one word written in this step
    logic                error;  // uncorrectable in both replicas, walk stopped
    logic [ADDR_W-1:0]   next_key;  // first address not yet visited
    logic [FRAMES_W-1:0] frames;  // frames of the step, those passed in included
  } hem_walk_rsp_t;

  typedef struct packed {
    logic [PART_W-1:0] partition;
    hem_cmd_t          cmd;
    hem_ctx_t          ctx;  // valid when the command resumes
  } hem_grant_t;

  typedef struct packed {
    logic [PART_W-1:0]   partition;
    logic [FRAMES_W-1:0] frames;  // frames the step held the engine
    logic                finished;  // command complete, completion queued
    hem_ctx_t            ctx;  // cursor to keep when not finished
  } hem_step_t;

  typedef struct packed {
    logic [PART_W-1:0]   partition;
    logic [COOKIE_W-1:0] cookie;
    hem_status_e         status;
  } hem_cpl_req_t;

  // Admission asks for every word a command will pop, per class, at once.
  // Of those, shadow words replace words that the same command unlinks. They
  // are not charged to the partition and may come from the maintenance
  // reserve, which no other request can reach.
  typedef struct packed {
    logic [PART_W-1:0]               partition;
    logic [NUM_CLASSES-1:0][2:0]     count;
    logic [NUM_CLASSES-1:0][2:0]     shadow;  // at most count
  } hem_adm_req_t;

  typedef struct packed {
    logic        ok;
    hem_status_e status;  // ST_CAP_EXCEEDED or ST_NO_SPACE when refused
  } hem_adm_rsp_t;

  // A word that is unlinked goes to deferred free and returns to its free
  // list once every lookup that could hold its address has left.
  typedef struct packed {
    logic [PART_W-1:0]  partition;
    logic [CLASS_W-1:0] class_id;
    logic [PTR_W-1:0]   ptr;
  } hem_free_t;

  // HOST RING REGISTERS
  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned RING_LOG2_W = 4;  // ring of 2^n entries, n in 1..15
  localparam int unsigned HOST_ADDR_W = 64;

  typedef struct packed {
    logic                   enable;
    logic [HOST_ADDR_W-1:0] cmd_base;
    logic [RING_LOG2_W-1:0] cmd_size_log2;
    logic [RING_IDX_W-1:0]  cmd_prod;
    logic [HOST_ADDR_W-1:0] cpl_base;
    logic [RING_LOG2_W-1:0] cpl_size_log2;
    logic [RING_IDX_W-1:0]  cpl_cons;
  } hem_ring_cfg_t;

  typedef struct packed {
    logic [RING_IDX_W-1:0] cmd_cons;
    logic [RING_IDX_W-1:0] cpl_prod;
    logic                  cpl_phase;  // phase written with the next completion
    logic                  stopped;  // fetching stopped by an AXI error
    logic [1:0]            error_resp;  // response code of that error
    logic                  cpl_event;  // pulse, a completion was written
    logic                  error_event;  // pulse, fetching stopped
  } hem_ring_status_t;

  // Index mask of a ring of 2^n entries.
  function automatic logic [RING_IDX_W-1:0] ring_mask(logic [RING_LOG2_W-1:0] size_log2);
    return RING_IDX_W'((32'd1 << size_log2) - 1);
  endfunction

  // VRF TO PARTITION MAP ACCESS
  typedef struct packed {
    logic              valid;
    logic [VRF_W-1:0]  vrf;
    logic [PART_W-1:0] partition;
  } hem_map_req_t;

  typedef struct packed {
    logic              valid;
    logic              ok;  // write taken, or read data valid
    logic [PART_W-1:0] partition;
    logic              faulted;  // VRF marked faulted, read and query answers
  } hem_map_rsp_t;

  // Route count change of one VRF, applied when a command completes.
  typedef struct packed {
    logic             valid;
    logic [VRF_W-1:0] vrf;
    logic             decrement;
  } hem_route_delta_t;

  typedef struct packed {
    logic             valid;
    logic [VRF_W-1:0] vrf;
  } hem_vrf_use_t;

endpackage
