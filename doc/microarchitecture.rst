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
     - one class, packs the node into the narrowest word
   * - Overflow table
     - ``hem_ovf_table``
     - 512 IPv6 routes above /64, one compare pipeline per lane
   * - Maintenance sequencer
     - ``hem_maint_seq``
     - init writes, then a wave in every frame, up to three in flight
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
   * - Accounts
     - ``hem_alloc_accounts``
     - reservation, cap and usage per partition and class
   * - VRF map
     - ``hem_vrf_map``
     - partition and route count per VRF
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
     - memory output registered, where SECDED correction will sit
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

The update engine hands the sequencer *waves*. A wave carries up to three
memory operations and two probes. The sequencer takes a wave in any slot-0
cycle and presents each operation to its memory in that memory's
maintenance slot, which is exactly when the bubble passes it. A lookup ahead
of the bubble reads every memory before the wave's writes and a lookup
behind it reads every memory after them, so the writes of one wave are seen
together.

A probe rides the bubble down a lane and compares the full ``{addr, code}``
key. The lane shows every word the probe reads on its taps, so the engine
captures the whole search path in one wave. The two lanes read their own
replicas, so one wave can carry two different probes. An insert of
``s/L`` probes ``{s, L}`` on lane 0 and ``{e+1, 0}`` on lane 1.

A wave lasts 27 cycles and one is taken per frame, so up to three are in
flight. The sequencer keeps each one in its own entry with its own phase.
Stage memories are read every three cycles and the frame is ten cycles
long, so at most one wave meets a given port in any cycle. Waves are
applied in the order they were taken.

Every slot-0 bubble carries a two-bit wave id, whether it takes a wave or
not. The id is on ``wave_id_o`` in the slot-0 cycle and on every tap and
probe response the bubble produces, and ``wave_done_o`` names the finished
wave on ``wave_done_id_o``. The engine matches taps to its waves by id.
Maintenance reads are allowed on the root and default tables as well as on
node memories, and the lanes show the word on the table's tap.

.. list-table:: Wave ports of the sequencer
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``wave_valid_i``, ``wave_ready_o``, ``wave_i``
     - in, out, in
     - engine wave. Ready is high in every slot-0 cycle after init, except
       in the scrubber's frame while the scrubber offers a wave
   * - ``wave_id_o``
     - out
     - id of the bubble in this slot-0 cycle
   * - ``wave_done_o``, ``wave_done_id_o``
     - out
     - pulse 27 cycles after a wave was taken, with its id
   * - ``scrub_valid_i``, ``scrub_ready_o``, ``scrub_wave_i``
     - in, out, in
     - scrubber wave, operations only. Its probes are ignored
   * - ``scrub_period_i``
     - in
     - ``SCRUB_PERIOD``
   * - ``scrub_done_o``
     - out
     - with ``wave_done_o`` when the finished wave was the scrubber's

The engine has slot 0 whenever it offers a wave, and the scrubber takes the
frames the engine leaves idle. Frames are counted from init done. In the
first frame and then one frame of every ``scrub_period_i`` the scrubber goes
first if it offers a wave, which bounds its wait under full update load. A
period of 0 leaves the scrubber the idle frames only. A scrubber wave is
numbered and finished like an engine wave.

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

Allocator
---------

Each class has a free list, a stack in its own memory. A pop takes the top
pointer and hands it out two cycles later. A freed word waits in the
deferred queue, stamped with its handover cycle, and returns to its list
``lookup_latency + frame_len`` cycles later, when no lookup can still hold
its address. The queue holds 32 words and ``free_ready_o`` drops before it
fills, so the engine holds a word until it is taken.

An admission takes four to six cycles. The account row of the partition and
the class sums (words used, and words held back for unused reservations)
are read once the sums have settled, three cycles after the last change of
any account. Two register stages then compute, per class, the room beyond
the reserve, the room left for the other partitions' unused reservations,
the cap margin, and the same figures as if deferred free had drained. The
last stage reduces the per-class verdicts to an answer or a retry. Frees
wait while an admission or an account write is judged, so nothing moves
under the check. A waiting admission lets frees in and tries again after
the next word returns to a free list, or after four cycles.

The reserve is tracked per class as a count of words lent to shadow words.
A returning word of the class repays a lent word before it adds to the
room, and a release repays the words that were promised and not popped.
The free list never drops below the promised words plus the reserve less
the lent words, which the allocator asserts and the proof checks.

We keep the accounts in flops: the usage, reservation and cap of every
partition and class, 16 by 17 entries of 17 bits each at full size. The
class sums are two adder stages over groups of four partitions, and the
admission reads one partition row through a registered multiplexer.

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

Every array over 4,096 bits is tiled from ASAP7 fakeram macros inside
``hem_ram_sp``. Smaller arrays are flops.
