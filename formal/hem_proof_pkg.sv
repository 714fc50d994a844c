// Configurations of the proof harnesses.
package hem_proof_pkg;
  import hem_pkg::*;

  // ALLOCATOR PROOF SIZE
  // The proof size with words in the first IPv6 class and the overflow class
  // only, which are the classes the harness asks for, and a frame of four
  // cycles. Every class has its own list, so the others add state and no
  // behaviour. The free lists then fill in six cycles and a freed word
  // returns after 16, so release and reuse fall within the proof depth.
  function automatic hem_cfg_t alloc_proof_cfg();
    hem_cfg_t cfg;
    cfg = HEM_CFG_PROOF;
    cfg.depth4 = '0;
    cfg.depth6 = '0;
    cfg.depth6[0] = HEM_CFG_PROOF.depth6[0];
    cfg.frame_len = 4;
    return cfg;
  endfunction

  // WAVE CONTROL
  // The fields of a wave operation that decide where and when it is applied.
  typedef struct packed {
    logic        valid;
    hem_mnt_op_e op;
    hem_target_e target;
    logic        family;
    logic [STAGE_W-1:0] stage;
    logic [3:0]  addr;
    hem_root_t   root;
  } wave_op_ctl_t;

  typedef wave_op_ctl_t [WAVE_WRITES-1:0] wave_ctl_t;

endpackage
