Hematite-LPM microarchitecture
==============================

The engine keeps the sorted range endpoints of every VRF and family in a
B-tree with one node per SRAM word. Two lanes search the trees in a fixed
pipeline, and a maintenance sequencer applies route updates in a reserved
cycle of every ten-cycle frame, so lookups never stall and never see a half
applied update.

.. code-block:: text

              lane 0 requests                       lane 1 requests
                    |                                     |
   +----------------v----------------+  +----------------v----------------+
   | ingress, root table (replica 0) |  | ingress, root table (replica 1) |
   | stage 0 .. stage 7              |  | stage 0 .. stage 7              |
   |   level memories (replica 0)    |  |   level memories (replica 1)    |
   | result, default table           |  | result, default table           |
   +----------------+----------------+  +----------------+----------------+
                    |        ^  overflow table  ^         |
                    v        +------ (shared) --+         v
               responses              ^              responses
                                      | writes, probes, taps
                          +-----------+-----------+
                          | maintenance sequencer |
                          +-----------+-----------+
                                      | waves
   AXI4-Lite --> registers    +-------+--------+     allocator, VRF map
   AXI4 <------> ring engine ->  queues -> scheduler -> tree update engine

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Work
   * - Frame
     - ``hem_frame``
     - slot counter, slot 0 is the reserved cycle
   * - Lane
     - ``hem_lane``
     - ingress, root table, eight ``hem_level_stage`` instances, result
   * - Level stage
     - ``hem_level_stage``
     - memory read, correction register, compare and child select
   * - Level memory
     - ``hem_level_mem``
     - one class, packs the node into the narrowest word, SECDED encode and
       correct
   * - ECC log
     - ``hem_ecc_log``
     - counts and first-error log of the lookup-path ECC events
   * - Overflow table
     - ``hem_ovf_table``
     - 512 IPv6 routes above /64, one compare pipeline per lane
   * - Maintenance sequencer
     - ``hem_maint_seq``
     - init writes, then one wave at a time
   * - Registers
     - ``hem_host_regs``
     - AXI4-Lite register file, map access, interrupt
   * - Ring engine
     - ``hem_ring_engine``
     - command fetch and completion writes on AXI4
   * - Command queues
     - ``hem_cmd_queue``
     - a few commands per partition
   * - Scheduler
     - ``hem_sched``
     - deficit round robin, completion credits, suspended commands
   * - Allocator
     - ``hem_alloc``
     - free lists per class, admission, deferred free
   * - VRF map
     - ``hem_vrf_map``
     - partition and route count per VRF, faulted flags
   * - Tree update engine
     - ``hem_tree_engine``
     - probes, node edits, splits, merges, completions

Lane timing
-----------

Cycle 0 is the cycle in which a request is accepted. Every memory on the
lookup path is read in one fixed cycle, so the bubble of slot 0 passes each
memory in one known cycle of every frame. That cycle is the memory's
maintenance slot.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - request accepted
   * - 1
     - root table read, overflow entries sampled by the compare
   * - 3 + 3s
     - stage ``s`` memory read (stages 0 to 7)
   * - 4 + 3s
     - SECDED correction of the memory output, registered
   * - 5 + 3s
     - compare ``{key, code}`` with every entry, rank, candidate and child
   * - 26
     - default table read
   * - 27 to 29
     - merge of overflow, tree and default answers, status, output register
   * - 30
     - response valid

A stage compares the lookup key with all entries at once. The rank ``r`` is
the number of entries not above ``{key, code}``, where a lookup uses the
greatest code so it lands after every entry at its own address. The
candidate becomes entry ``r - 1`` and the next node is child ``r``. The
candidate that leaves the last stage is the tree answer, because a deeper
candidate is always greater than a shallower one.

Waves
-----

The update engine hands the sequencer one *wave* at a time. A wave carries
up to three memory operations and two probes. The sequencer takes it in a
slot-0 cycle and presents each operation to its memory in that memory's
maintenance slot, which is exactly when the bubble passes it. A lookup ahead
of the bubble reads every memory before the wave's writes and a lookup
behind it reads every memory after them, so the writes of one wave are seen
together.

A probe rides the bubble down a lane and compares the full ``{addr, code}``
key. The lane shows every word the probe reads on its taps, so the engine
captures the whole search path in one wave. The two lanes read their own
replicas, so one wave can carry two different probes. An insert of
``s/L`` probes ``{s, L}`` on lane 0 and ``{e+1, 0}`` on lane 1.

The next wave is taken only after the previous one has left the last stage,
so the engine sees the result of its probe before it decides its writes.

Update path
-----------

1. The ring engine fetches commands from rings whose queue has room, in
   round robin, and pushes them into the partition's queue.
2. The scheduler picks a partition by deficit round robin and grants one
   step. It takes a completion place for the command at its first grant.
3. The engine checks the command, reads the partition of its VRF from the
   VRF map, and probes the tree, the overflow table or the default table.
4. The engine asks the allocator for every word the command may need, at
   once, and refuses the command before any write if one is missing.
5. The engine writes in one or more waves and hands the completion to the
   ring engine after the last write wave has passed the last stage.
6. Words that a command unlinks go to deferred free and return to their
   free list after the pipeline has drained.

Tree update engine
------------------

The engine holds one command at a time. It offers a wave in every slot 0
it can use, with up to three of its own in flight, and tells its waves
apart by the id the sequencer gives each bubble. Taps and probe answers
that carry another id (a scrubber read, an older wave) are ignored.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``hem_cmd_range``
     - checks, start ``s`` and boundary ``e+1`` of the route
   * - ``hem_path_capture``
     - one per lane: root, default, probe answer, and the node word, pointer
       and child index of every level of the search path
   * - ``hem_leaf_edit``
     - the leaf after the insert or delete and the walk over its entries in
       ``[s, e]``, three cycles from the leaf tap
   * - ``hem_split_plan``
     - nodes an insert splits, tree full, and words per class
   * - ``hem_merge_plan``
     - siblings a delete must read, then borrows, merges and root shrink
   * - ``hem_cmd_outcome``
     - status and the kind of write
   * - ``hem_node_split``
     - insert of a separator into a node, split of an overfull node
   * - ``hem_node_join``
     - merge with a sibling or borrow from it, and the parent rewrite
   * - ``hem_wave_build``
     - probe, read and write waves, packed three operations to a wave

A tree command runs through these steps:

1. The probe wave carries ``{s, L}`` on lane 0 and ``{e+1, 0}`` on lane 1
   (both ``{s, L}`` when the route ends at the all-ones address). Each
   lane's path is kept whole, so two path buffers of eight node words are
   held.
2. The leaf edit starts on the leaf tap. When the probe wave is done the
   plans are taken from the node counts of both paths, with the boundary
   applied before the start entry, so a node on both paths that gains two
   entries is counted once with both.
3. A delete that leaves its leaf under the minimum reads the siblings in
   read waves, one per level that can underflow (a level can only if its
   parent holds exactly the minimum), up to three reads to a wave. The
   siblings land in lane 1's buffer, which a delete does not need once its
   two probes share a leaf.
4. Admission asks for every word of the command at once. A split pops two
   words per node, one of which is shadow. A borrow pops two shadow words,
   a merge one, and a new root one that is not shadow.
5. The cascade runs from the leaf up, one level at a time: two cycles per
   split and three per merge or borrow. Left halves and merged nodes go to
   lane 0's buffer, right halves to lane 1's.
6. The write waves carry the new words, deepest stage first, at most one
   per memory and three per wave. The link (the rewritten parent or the
   root table entry) goes in the wave of the last new word. A leaf split
   takes two write waves, because its two halves share a memory.
7. After every wave of the command is done, the replaced words are handed
   to deferred free one at a time, each held until the allocator takes it,
   and then the completion is offered.

An insert whose leaf has room and a delete that keeps its leaf at least at
the minimum rewrite the leaf in place in one wave. The first insert into an
empty tree writes the leaf and the root table entry in one wave, and the
delete of the last entry writes the root table entry alone.

A deleted start entry held in an internal node is replaced by its
successor. Lane 0's search passes to the right of the entry and then down
the leftmost children, so the successor is the first entry of lane 0's
leaf once the edit has removed the boundary. A boundary held in an internal node
is found by lane 1 in a node that lane 0's path shares. Its count is
lowered in place, or, when it ends no other route, the last entry of lane
0's leaf takes its slot. Either way the internal node is rewritten in the
linking wave unless the merge cascade rebuilds it.

We refuse, as unsupported, every command whose entries in ``[s, e]`` lie in
nodes the plan does not rewrite: two probes in different leaves (other
than for an internal boundary), an internal entry in ``[s, e+1]`` on the
path that the command does not remove, and an internal delete whose
route may have a covering route's start entry in the left subtree, which
no probe reads. These are left to the range rewriter.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Copies
     - Words
     - Word
   * - Level memory, IPv4, stages 2 to 7
     - 2
     - per class
     - count, 15 entries of 90 bits, 16 child pointers (none in leaves)
   * - Level memory, IPv6, stages 0 to 7
     - 2
     - per class
     - count, 7 entries of 125 bits, 8 child pointers (none in leaves)
   * - Root table
     - 2
     - 2 x VRFs
     - valid, stage, pointer
   * - Default table
     - 2
     - 2 x VRFs
     - valid, next hop
   * - Overflow table
     - 1, flops
     - 512
     - valid, VRF, prefix, length, next hop
   * - Free lists
     - 1
     - per class
     - node pointer
   * - VRF map
     - 1
     - VRFs
     - partition, route count
   * - Faulted flags
     - 1, flops
     - VRFs
     - one bit

Every array over 4,096 bits is tiled from ASAP7 fakeram macros inside
``hem_ram_sp``. Smaller arrays are flops.

SECDED
------

Every word of the level memories, the root table and the default table is
stored with SECDED check bits. We use an extended Hamming code with even
parity over granules of at most 128 data bits. A granule of ``k`` data bits
has ``r + 1`` check bits, with ``r`` the smallest number such that
``2^r >= k + r + 1`` (9 for 128 bits, 6 for the 21-bit root and default
records). The package function ``secded_check_w`` gives this width.

Within a granule the code positions count from 1. Hamming check bit ``j``
sits at position ``2^j`` and covers every position with bit ``j`` set, and
data bit ``i`` takes the ``i``-th position that is not a power of two
(data bit 0 at position 3, bit 1 at 5, bit 2 at 6). The overall parity bit
covers the data and the Hamming bits. The check field of a granule holds
the Hamming bits in bits ``r-1:0`` and the overall parity in bit ``r``.
Check bits of all-zero data are all zero, so the empty words that init
writes are valid code words.

The decoder gives a syndrome of ``r + 1`` bits: the recomputed Hamming bits
XOR the stored ones (the code position of a single flip) and, on top, the
overall parity mismatch.

.. list-table:: Decoder outcome
   :header-rows: 1

   * - Parity mismatch
     - Position
     - Outcome
   * - 0
     - 0
     - ``ECC_CLEAN``
   * - 1
     - 0 to ``k + r``
     - ``ECC_CORRECTED``. Position 0 is the parity bit, a power of two a
       Hamming bit, anything else the data bit there, which is flipped back
   * - 1
     - above ``k + r``
     - ``ECC_UNCORRECTABLE``, three or more flips
   * - 0
     - not 0
     - ``ECC_UNCORRECTABLE``, two flips

Word format
~~~~~~~~~~~

A word wider than 128 bits is cut into granules of 128 bits from bit 0 up,
and the last granule holds the rest. The stored word is the data followed by
the check fields of the granules, granule 0 lowest. Every check field takes
9 bits except the last one, which has the width of its own granule. The RAM
wrapper therefore holds, from bit 0 up:

.. code-block:: text

   [DATA_W-1:0]                       node data (count, entries, children)
   [DATA_W+9g+8 : DATA_W+9g]          check field of granule g
   [WORD_W-1 : DATA_W+9(G-1)]         check field of the last granule

``hem_secded_word_enc`` and ``hem_secded_word_dec`` (parameter ``WIDTH``)
build this layout from ``hem_secded_enc`` and ``hem_secded_dec``. The word
decoder reports the worst outcome of its granules, with the granule and
syndrome of the lowest granule that has it. The root and default records are
one granule each, stored as ``{check, record}``.

.. list-table:: Stored words, full size
   :header-rows: 1

   * - Memory
     - Data bits
     - Granules
     - Check bits
     - Word
   * - IPv4 level memory, stages 2 to 6
     - 1,671
     - 14
     - 122
     - 1,793
   * - IPv4 leaves
     - 1,399
     - 11
     - 98
     - 1,497
   * - IPv6 level memory, stages 0 to 6
     - 1,015
     - 8
     - 71
     - 1,086
   * - IPv6 leaves
     - 879
     - 7
     - 62
     - 941
   * - Root table
     - 21
     - 1
     - 6
     - 27
   * - Default table
     - 21
     - 1
     - 6
     - 27

Correction on the lookup path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The level stage corrects the RAM output in the cycle after the read, on its
way into ``node_q2``, and registers the outcome with the word. A record that
read an uncorrectable word gets its ``error`` bit set in the compare cycle
and reads no further memory, so a corrupt pointer is never followed. The
root table is corrected in the cycle that forms the first pipeline record,
and an uncorrectable root gives a record with ``error`` set and no root.
The default table is corrected in the merge cycle, and an uncorrectable
default entry read by a lookup turns its answer into an error as well.

Taps show the corrected word with its outcome in ``ecc``. A maintenance read
of the root table or default table is shown on ``tap_root_o`` or
``tap_default_o`` in the same cycle as a probe of the same bubble would be.
A wave must not carry a probe and a root or default table operation on the
same lane, because both use the table's one port in the same cycle.

Each lane reports one ECC event per stage, one for the root table and one
for the default table, for lookups only. ``hem_ecc_log`` adds them up in two
cycles, registering the per-cycle sums and the first uncorrectable event,
and keeps the counts and the log for the registers.

The 128-bit decoder takes about 8 XOR levels for the syndrome and parity,
then an 8-bit compare per data bit and one XOR. Synthesized at the slow
corner between two registers (``make synth-unit`` with a register wrapper
that is not part of the design), it comes to 665 ps of the 3,000 ps cycle,
before the macro's own read delay. The encoder puts an XOR tree of about 8 levels on the maintenance
write data in the slot cycle, in front of the RAM write port.

Faulted flags
~~~~~~~~~~~~~

The VRF map keeps one faulted flag per VRF in flops, apart from the map RAM,
so that a set from the engine, a clear from software and the flag in a
query or read answer never wait for the RAM port. The engine sets a flag
through ``fault_set_i`` (``valid``, ``vrf``), and the map answers carry it
in ``hem_map_rsp_t.faulted``. A set of a clear flag pulses ``fault_event_o``,
which sets ``IRQ_STATUS.FAULT``, and a counter keeps the number of set
flags.

