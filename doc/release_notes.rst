Release notes
=============

Version 1.0
-----------

Version 1.0 is the first release of the block as a whole. It holds:

- Two lookup lanes that accept in nine cycles of ten and answer every
  request exactly 30 cycles later, in order, from per-VRF B-trees of IPv4
  and IPv6 range endpoints, with a default route per VRF and family and an
  overflow table for IPv6 routes longer than /64.
- Inserts, replaces and deletes applied in the reserved slot of every
  ten-cycle frame, with splits, borrows, merges, two-pass deletes and the
  range walk of covering routes, so that every lookup sees the table before
  or after each command.
- Per-partition command and completion rings over AXI4 with burst command
  fetch, completion write bursts and the read-error rule, an AXI4-Lite
  register file, deficit round-robin scheduling that keeps debt and repays
  it by rounds, the VRF-to-partition map and node accounts with admission,
  deferred free and reservations.
- SECDED on every word of the level, root and default tables, an error log,
  faulted-VRF flags and a background scrubber with a period whose smallest
  legal value is 2.
- Per-VRF hit, miss and error counts per lane.

What was measured for this release, and with which make target, is in the
README (Measured results, Synthesis, Layout, Equivalence and gate-level
simulation, Coverage, Formal proofs and Mutants). The figures that miss a
target, and the checks that were not run or did not finish, are listed in
the README's Known issues and in ``dv/known_issues.list``. In short:

- The 99th percentile of covering routes in ``top_walk_latency`` misses
  600 cycles in the simulator's draw, because a walk cannot rewrite more
  than one leaf per frame. The random 32K table meets every update target.
- Layout: under minimum port delays of 0 on both sides of every unit
  border, with setup and hold judged at WC and BC, eleven targets are
  routed and ten of them meet both checks at both corners, the whole
  block at the proof configuration among them. The scrubber misses setup
  on inputs through its tap select. The level stages 6 and 7 miss the
  clock by far after the clock tree, because the leaf stage's row mux
  spans 2,121 macros without a register stage and no clock buffer can
  stand between the macro columns. The tree engine and range rewriter at
  the full configuration were not laid out to the end, and the overflow
  table was not laid out. The whole block
  was laid out at the proof configuration only, and its timing is not the
  product's.
- The end-to-end proof of lookup answers is bounded, and the whole range
  rewriter and tree engine are proved equal to their netlists by parts
  only.
