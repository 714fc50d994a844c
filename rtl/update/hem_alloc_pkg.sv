// Class geometry shared by the node allocator and its parts.
package hem_alloc_pkg;
  import hem_pkg::*;

  localparam int unsigned ALLOC_RESERVE_W = 2;  // reserve words lent at once, at most 2

  function automatic int unsigned alloc_class_depth(hem_cfg_t cfg, int unsigned class_id);
    if (class_id == CLASS_OVF) begin
      return cfg.ovf_entries;
    end
    if (class_id < MAX_STAGES) begin
      return has_memory(cfg, FAM_V6, class_id) ? depth(cfg, FAM_V6, class_id) : 0;
    end
    return has_memory(
        cfg, FAM_V4, class_id - MAX_STAGES
    ) ? depth(
        cfg, FAM_V4, class_id - MAX_STAGES
    ) : 0;
  endfunction

  // Two words of every tree class are kept for the shadow words of a split,
  // merge or borrow. The overflow table needs none.
  function automatic int unsigned alloc_class_reserve(hem_cfg_t cfg, int unsigned class_id);
    return (class_id != CLASS_OVF && alloc_class_depth(cfg, class_id) != 0) ? 2 : 0;
  endfunction

  // The bits that a decrement flips: the lowest set bit and every bit below
  // it, or every bit of zero. A late request that takes one word then only
  // gates the mask and stays off the carry chain.
  function automatic logic [ALLOC_WORD_W-1:0] alloc_borrow_mask(logic [ALLOC_WORD_W-1:0] value);
    logic [ALLOC_WORD_W-1:0] mask;
    mask[0] = 1'b1;
    for (int unsigned i = 1; i < ALLOC_WORD_W; i++) begin
      mask[i] = mask[i-1] && !value[i-1];
    end
    return mask;
  endfunction

endpackage
