// Entry addressing of the command and completion rings in host memory.
package hem_ring_pkg;
  import hem_pkg::*;

  localparam int unsigned CMD_SHIFT = 5;  // 32-byte commands
  localparam int unsigned CPL_SHIFT = 4;  // 16-byte completions

  // The ring base is aligned to the ring size, so the index is ORed in.
  function automatic logic [HOST_ADDR_W-1:0] ring_entry_addr(
      logic [HOST_ADDR_W-1:0] base, logic [RING_LOG2_W-1:0] size_log2, logic [RING_IDX_W-1:0] index,
      int unsigned entry_shift);
    return base | (HOST_ADDR_W'(index & ring_mask(size_log2)) << entry_shift);
  endfunction

endpackage
