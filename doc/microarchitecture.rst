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
     - init count, source arbitration, waves in flight and their ends
   * - Maintenance ports
     - ``hem_maint_ports``
     - init writes, held wave operations, per-cycle port schedule and data
   * - Registers
     - ``hem_host_regs``
     - AXI4-Lite channels, address decode, map access, read data
   * - Status registers
     - ``hem_host_status_regs``
     - interrupt, global settings, map status, lookup-path ECC and faults
   * - Account registers
     - ``hem_host_acct_regs``
     - account select, reservation and cap writes to the allocator
   * - Maintenance registers
     - ``hem_host_maint_regs``
     - scrubber, VRF counter snapshot and walk chunk registers
   * - Partition registers
     - ``hem_host_part_regs``
     - ring geometry, producer and consumer indices, weight, per partition
   * - Ring engine
     - ``hem_ring_engine``
     - stop and restart, status, with ``hem_ring_fetch`` (burst command
       reads) and ``hem_cpl_writer`` (completion buffers and burst writes)
   * - Command queues
     - ``hem_cmd_queue``
     - eight commands per partition
   * - Scheduler
     - ``hem_sched``
     - deficit round robin, completion credits, suspended commands
   * - Allocator
     - ``hem_alloc``
     - init, reserve and deferred counts, host read of the class counts
   * - Admission
     - ``hem_alloc_admit``
     - admission check, account register writes, promised words
   * - Free lists
     - ``hem_alloc_lists``
     - one stack per class in a single-port RAM, pop answer
   * - Deferred free
     - ``hem_alloc_deferred``
     - stamped handover queue and release stage
   * - Accounts
     - ``hem_alloc_accounts``
     - reservation, cap and usage per partition and class
   * - VRF map
     - ``hem_vrf_map``
     - partition, route count and tree flags per VRF, faulted flags
   * - Tree update engine
     - ``hem_tree_engine``
     - probes, node edits, splits, merges, completions
   * - Range rewriter
     - ``hem_range_walk``
     - covered-interval walks of a command's range, in chunks
   * - Scrubber
     - ``hem_scrub``
     - background read of every stored word, write-back and repair
   * - VRF counters
     - ``hem_vrf_counters``
     - hit, miss and error counts per VRF, one instance per lane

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

A probe with its ``sibling`` flag set follows its key like any probe until
the stage above the leaves. There it takes the neighbour of the ranked
child ``r`` instead of ``r`` itself: child ``r + 1`` while ``r`` is below
the node's count, else child ``r - 1``. The leaf stage then reads and taps
that sibling with its pointer. The stage picks the neighbour with the same
one-hot select as the child, so the compare cycle gains one mux. A node
without entries has no neighbour, and the probe stops there as a record
with an error does. When the root is a leaf there is no stage above the
leaves, so the leaf stage reads nothing for a sibling probe. The result
stage gives no probe answer for it.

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
     - engine wave. Ready is a register, high in a slot-0 cycle after init
       unless the scrubber was given that slot in the cycle before
   * - ``wave_soon_i``
     - in
     - the engine side offers a wave in the next cycle (a hint, read in the
       last cycle of the frame)
   * - ``wave_id_o``
     - out
     - id of the bubble in this slot-0 cycle
   * - ``wave_done_o``, ``wave_done_id_o``
     - out
     - pulse 27 cycles after a wave was taken, with its id
   * - ``scrub_valid_i``, ``scrub_ready_o``, ``scrub_wave_i``
     - in, out, in
     - scrubber wave, operations only. Its probes are ignored. Ready is a
       register like the engine's, and the two are never high together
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
period of 0 leaves the scrubber's reads the idle frames only. A scrubber
wave that writes (a write-back) goes first in any frame and restarts the
frame count, so the next guaranteed frame is a whole period later. A
scrubber wave is numbered and finished like an engine wave.

The sequencer expects the same handshake on both ports. A source raises
its valid without looking at its ready, and holds it with the wave
unchanged until the wave is taken, which assertions check. Both readies
are registers. The owner of slot 0 is chosen in the last cycle of the frame
(slot 9) from what the ports show then, so no path runs from a valid or a
wave to a ready. The scrubber is given the slot when it offers in slot 9
and either goes first or the engine side neither offers nor raises
``wave_soon_i``. Otherwise the engine is ready in slot 0.

Because the readies are registers, both sources show their offers a cycle
ahead of slot 0:

- The engine side raises ``wave_soon_i`` in the cycle before its valid. The
  engine drives it from the input of its offer register, less the accept
  and the decision's cancel of its first read wave. An accept comes only in
  slot 0, so neither the engine's ready nor its decision logic reaches the
  hint, and a read wave that the decision cancels in slot 9 leaves that
  frame idle. The range rewriter makes its hint from registers of the
  states that offer in the next cycle, and the top completes it with the
  sequencer's ready and the scheduler's ``others_wait_o`` (see Range
  rewriter). An engine wave
  first offered in slot 0 therefore still keeps an idle frame from the
  scrubber, and the engine's first write wave takes the first slot after
  its plan. A wrong hint costs a slot but never breaks the handshake.
- The scrubber raises a write-back neither in slot 0 nor in slot 9. A
  write-back on offer in slot 0 was therefore on offer in slot 9, so no
  engine wave is taken while one waits. A scrubber read first offered in
  slot 0 waits for the next frame.

Update path
-----------

1. The ring engine fetches commands in bursts from rings whose queue has
   room, in round robin, and pushes them into the partition's queue.
2. The scheduler picks a partition by deficit round robin and grants one
   step. It takes a completion place for the command at its first grant.
   While the step runs, ``others_wait_o`` tells the range rewriter
   whether another partition can take the next grant, two cycles after the
   queue and ring inputs that make it so, and the rewriter then ends its
   chunk at the next batch boundary.
3. The engine checks the command, reads the partition of its VRF from the
   VRF map, and probes the tree, the overflow table or the default table.
4. The engine asks the allocator for every word the command may need, at
   once, and refuses the command before any write if one is missing.
5. The engine writes in one or more waves and hands the completion to the
   ring engine in the cycle in which its last write wave is taken.
6. Words that a command unlinks go to deferred free from that cycle on and
   return to their free list after the pipeline latency.

Scheduler
---------

The scheduler (``hem_sched``) runs deficit round robin in rounds. A round
credits every eligible partition with its weight and then grants one step
to each partition whose deficit became positive, in rotating order. A
partition that turns eligible during a round joins the next one. A step's
charge (frames times ``MAX_WEIGHT``) is multiplied in a register stage and
applied three cycles after the step ends.

A partition with no command left loses its positive credit once its charge
is in, and keeps a negative deficit as debt. Every round start credits each
partition that is not eligible and in debt with the same number of weights
that it gives the eligible ones (one, or the 2^k of a fast-forward), and
stops at zero. The credit reuses the values that the fast-forward pipeline
already holds for every partition (one round, and the advanced deficit), so
it adds a clamp and a select per partition and no adder.

The scheduler holds weights in ``CFG.weight_w`` bits and step frames in
``CFG.frames_w`` bits, and larger inputs saturate. The full and reduced
configurations use 8 and 12 bits, the widths of the register and of the
engine's frame count, so a charge takes 20 bits and a deficit 22 bits. The
proof configuration uses 3 and 3, so that its proofs cover every weight and
step cost that its scheduler can hold (1 to 7 each).

When one round would leave no eligible partition positive, we skip rounds.
A four-stage pipeline finds the smallest power of two of rounds that makes
some eligible partition positive and adds that many rounds of credit to
every eligible deficit in one cycle. The pipeline restarts on every deficit
change. A fast-forward that would leave no eligible partition positive is
held back, since its shift was found for an eligible set that has changed,
and the next cycle brings a shift for the current set.

Eligibility is registered. The completion writer's free count drops in the
cycle after a completion is taken, one cycle before the scheduler's count of
started commands, so the completion taken in the last cycle is added back.
Without that a partition would leave the eligible set for one cycle and
restart a fast-forward.

The queue pop is registered and leaves one cycle after the first grant of
a command, so that the engine's ready does not reach the command queue.
By then the command is held in the grant register and its partition is
marked active, so the head that the queue shows for one more cycle is not
used.

The engine idles between steps only while the scheduler picks. The longest
idle time comes with a fast-forward after a step whose partition has no
command left:

.. list-table:: Cycles from the end of a step to the next grant
   :header-rows: 1

   * - Part
     - Cycles
   * - charge multiplied and applied
     - 3
   * - positive credit of the emptied partition cleared
     - 1
   * - fast-forward pipeline
     - 4
   * - pick and context read, grant offered in the next cycle
     - 1

That is 9 cycles, within the frame that the specification allows. The
scheduler proof shows the limit of one frame by k-induction, so at every
depth, and the unit testbench measured 9 cycles for a lone partition of
weight 1 against a largest weight of 100.

``others_wait_o`` is set while a step runs and another partition is
eligible with a deficit that one more round leaves positive. A partition
whose charge is still in the pipeline is left out until the charge is
applied, so a partition that has just finished a step does not hold the
flag up at the start of the next partition's step.

Ring engine
-----------

The ring engine keeps the update engine fed when host memory answers in
hundreds of cycles. Reads of every partition are in flight at once, each
partition on its own AXI ID, and completions leave in bursts.

Command fetch
~~~~~~~~~~~~~

``hem_ring_fetch`` keeps per partition the consumer index and the number of
commands asked for and not yet pushed or dropped. A partition may ask when
its ring holds commands beyond those asked for and its queue has room, where
room is the queue depth less the queued commands less those asked for. A
round-robin arbiter picks one partition a cycle, and the read takes as many
commands as the ring holds and the room allows, cut at the ring's end and at
the 4 KB page. The read address is registered, so a partition asks again
in the cycle after its read was issued, with the count already raised.

Bursts of one ID return in order, so every partition assembles its commands
from its own beats: a first-beat register of 128 bits and a beat parity per
partition. A command's second beat writes the command register, and the
push into the queue follows in the next cycle, one push per cycle at most.
The asked count drops with the push, in the same edge as the queue's count
rises, so the room never counts a command twice or not at all.

The first beat of a partition that carries SLVERR or DECERR sets the
partition's drop flag, pulses its read error and leaves the consumer index
at that command. While the flag is set every beat of the partition is
discarded, and each discarded command gives its room back on its second
beat. The flag clears when the asked count reaches zero, which takes every
burst still in flight, and the partition asks again only after RESTART.
Setting ``ENABLE`` drops what the old ring still owes in the same way.

Queue depth
~~~~~~~~~~~

A lone partition keeps the update engine busy only if the commands in its
queue and in flight cover the time a freed place takes to be filled again.
After a pop the fetcher asks in the next cycle or the one after, the memory
answers after the round trip ``R``, and the two beats and the push register
add three cycles, so the new command is queued about ``R + 5`` cycles after
the pop. The engine takes a simple command in about ``t = 45`` cycles at
best and 100 at worst (see the measured results in the README). During
``R + 5`` cycles it takes ``(R + 5) / t`` commands, which must already be
queued, and it needs one more at the end:

.. list-table::
   :header-rows: 1

   * - Round trip ``R``
     - ``t`` = 45 cycles
     - ``t`` = 100 cycles
   * - 200 cycles
     - ``ceil(205 / 45) + 1`` = 6
     - ``ceil(205 / 100) + 1`` = 4
   * - 300 cycles
     - ``ceil(305 / 45) + 1`` = 8
     - ``ceil(305 / 100) + 1`` = 5

We made the queue 8 deep in the full and reduced configurations. That keeps
the engine busy at ``R`` = 200 with two commands to spare, and up to ``R``
of about 310 cycles for the fastest commands. The proof configuration
keeps 2. The host unit testbench runs one partition at a fixed round trip of
200 cycles with a scheduler model that holds each command 45 cycles, then
100, and its queue never ran dry once the first command had arrived
(100 commands in 4,913 cycles and 40 in 4,170, seed 1).

The depth costs area and one compare. Each queue entry is a 256-bit
command, so the 16 queues of the full size hold 32,768 bits of flops, twice
what four entries took. The VRF map's refusal rule compares every queued
command's VRF with the VRF of a map write, now 128 compares of 12 bits
against one registered VRF, ORed in one cycle.

Completion writes
~~~~~~~~~~~~~~~~~

``hem_cpl_writer`` keeps a buffer of 8 completions per partition, as deep as
the command queue, because completions wait in it for their write response
as commands wait in the queue for their data. Per partition it keeps the
head, the count, the entries in writes still in flight (``sent``), and the
entries ever put on the bus since ``CPL_PROD`` (``seen``).

A partition with unsent completions and a free place in its ring asks, and
the picked partition writes every unsent completion in one burst, cut at
the ring's end and at the 4 KB page. Its write address is registered and
its beats are read from the buffer one per cycle. The next burst may start
when the last beat of the previous one is taken, so writes of one partition
and of several are in flight at once. A FIFO per partition holds the sizes
of its bursts in flight, because responses of one ID return in order.

An OKAY response pops the burst's completions, moves ``CPL_PROD`` past them
and flips the phase at the ring's end. An error response pulses the write
error, and every later response of the partition pops nothing until no
write of the partition is in flight, so the failed burst and all after it
are written again after RESTART. Part of a failed burst may have landed and
software may already have read it, so the ring's free places count every
entry up to ``seen`` as used, and only an OKAY response lowers ``seen``.
A write still in flight when ``ENABLE`` is set again belongs to the old
ring. The partition waits for it, and an OKAY response pops its completions
without moving the new ring's index. An error response on such a write is
handled as any write error: it stops the partition, and its completions
stay in the buffer and are written into the new ring after RESTART. Read
data of the old ring, error or not, is dropped instead. No test covers the
error case.

Completion port
~~~~~~~~~~~~~~~

``cpl_ready_o`` is a register, so no path runs from ``cpl_i`` to it. A
completion taken for a partition whose buffer is full waits in a skid slot
of one entry, and the ready stays low until the slot has drained into that
buffer. The scheduler starts a command only with a free place for it, and
the free places count the buffer, so a completion never meets a full buffer
while that rule holds, and the port stays open. A
completion is therefore pushed in the cycle it is taken, as before. The host
unit testbench breaks the rule on purpose, starting commands without credit
while every write response is held, and checks that the slot holds the
completion with the port closed and that every completion is then written
once and in order.

Free places
~~~~~~~~~~~

The scheduler takes ``cpl_free_o`` to decide eligibility. It is registered
from the next state of the buffer, the skid slot and the indices, so it
drops in the cycle after a completion is taken, as the unregistered count
did, and the scheduler's add-back of that completion still holds.
``CPL_CONS`` and ``CPL_SIZE`` are registered on entry, so both reach the
count a cycle late. That can only understate the free places, because
software moves ``CPL_CONS`` forward and changes the size only while the ring
is disabled. The path from the ring registers to the scheduler thus starts
and ends at a register of the ring engine.

Synthesized alone at the full size against the unit budget (40% of the
cycle on each side of its ports), the ring engine meets the clock with
201 ps to spare, in 76,223 cells. Before the size was registered and the
ready taken off ``cpl_i`` it missed by 851 ps on the path from ``cpl_i`` to
``cpl_ready_o`` and by 442 ps from ``CPL_SIZE`` to the free places.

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
   * - ``hem_cmd_check``
     - the granted command, the partition query of its VRF, and its checks
       and range over ``hem_cmd_range``
   * - ``hem_cmd_range``
     - checks, start ``s`` and boundary ``e+1`` of the route
   * - ``hem_probe_path``
     - the probe wave and its sibling probe, both path captures and the
       overflow answer, the start
       of the leaf edit, the values at ``s`` and ``e+1``, and what is stored
       into the path buffers after the probe
   * - ``hem_maint_ecc``
     - inside ``hem_probe_path``: the copy each capture and sibling read
       takes, probes made again around an uncorrectable word, and the error
       events of the engine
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
   * - ``hem_node_halves``
     - the split of a wide node at a given count into two nodes and a
       median, shared by ``hem_node_split`` and ``hem_node_join``
   * - ``hem_cascade``
     - the split or merge cascade from the leaf up, one level at a time,
       over ``hem_node_split`` and ``hem_node_join``
   * - ``hem_pop_seq``
     - the word pops of an admitted command, two in flight, and the
       pointers they return
   * - ``hem_wave_build``
     - probe, read and write waves, packed three operations to a wave
   * - ``hem_sibling_read``
     - sibling pointers, the sibling a probe fetched, the read waves still
       owed and the taps that bring the siblings into lane 1's buffer
   * - ``hem_decision``
     - where a pass goes after its decision, and the status, write, node,
       free and word-count registers of the command
   * - ``hem_walk_step``
     - whether a command walks and when, the phase and value of its walk,
       and what the walk leaves, over ``hem_walk_ctrl``
   * - ``hem_walk_ctrl``
     - the walk request, its answer, the written flag, the context of an
       unfinished step and the frame count of the step
   * - ``hem_pass_seq``
     - the boundary pass and start pass of a two-leaf insert or a split
       delete, and the key each pass probes
   * - ``hem_internal_fix``
     - a deleted start entry held above the leaf, a boundary held in an
       internal node, and the leaf and node words they leave
   * - ``hem_write_set``
     - the tree writes a command still owes and the words it hands to
       deferred free once its waves are done
   * - ``hem_wave_issue``
     - the offer of each wave built by ``hem_wave_build``, the writes it
       carries, and the engine's waves in flight
   * - ``hem_engine_ports``
     - the completion, step, fault, route count and admission ports, and
       the frames and probes of each step

The engine file itself holds the control state machine and connects the
modules above. It also keeps the frame slot in a register, stepped from
``slot_i``, for the frame counts of the step and the walk, so that no path
runs from ``slot_i`` to an output port. Each module sees the states it acts in as single flags.
The engine's assertions are in ``hem_tree_engine_check``, which the
simulation file lists bind to every instance of the engine. Its ports
take the engine's ports and internal signals by name, and the states it
judges as flags, so it holds no copy of their encoding. Synthesis and the
lint of the synthesized build never read it.

A tree command runs through these steps:

1. The probe wave carries ``{s, L}`` on lane 0 and ``{e+1, 0}`` on lane 1
   (both ``{s, L}`` when the route ends at the all-ones address). Each
   lane's path is kept whole, so two path buffers of eight node words are
   held. A delete sends a sibling probe of ``{s, L}`` on lane 1 instead
   (see Sibling probe).
2. The leaf edit starts on the leaf tap and compares the leaf's entries a
   cycle later, from lane 0's path buffer, so that no compare hangs on the
   tap inputs. When the probe wave is done the
   plans are taken from the node counts of both paths, with the boundary
   applied before the start entry, so a node on both paths that gains two
   entries is counted once with both.
3. A delete that leaves its leaf under the minimum reads the siblings in
   read waves, one per level that can underflow (a level can only if its
   parent holds exactly the minimum), up to three reads to a wave. The
   leaf's sibling is read only when the sibling probe did not bring it. The
   siblings land in lane 1's buffer, which a delete does not need once its
   two probes share a leaf. The levels to read and their sibling pointers
   are registered in the last cycle of the plan, and the first read wave is
   built from those registers in the decision cycle and offered in the
   cycle after it. The decision only withdraws the offer when the command
   does not go on to reads, so neither the plan nor the decision logic
   reaches the wave register. A wave built from the plan's outputs put the
   path captures in front of every operation of the wave, the engine's
   worst path in synthesis. The plan starts from the leaf edit's new count,
   which the edit gives in its shift cycle, a cycle before its entries, so
   the offer is ready for the slot 30 cycles after the probe (the first that
   can carry the read, because the probe reads the leaf's parent word 21
   cycles after its own slot). Lookups are not affected, and the reads write
   nothing.
4. Admission asks for every word of the command at once. A split pops two
   words per node, one of which is shadow. A borrow pops two shadow words,
   a merge one, and a new root one that is not shadow. A delete with no
   read owed is judged in its decision and goes straight to admission.
   The allocator takes a pop in every cycle and answers each two cycles
   later, in order, so the engine asks for the next word before the one
   before it is answered, with at most two in flight. The two words of a
   leaf split then take four cycles instead of six, and in the top-level
   two-leaf test 43 of 52 inserts that split made their first write wave
   in the slot 50 cycles after their probe instead of 60.
5. The cascade runs from the leaf up, one level at a time: two cycles per
   split and three per merge or borrow. Left halves and merged nodes go to
   lane 0's buffer, right halves to lane 1's.
6. The write waves carry the new words, deepest stage first, at most one
   per memory and three per wave. The link (the rewritten parent or the
   root table entry) goes in the wave of the last new word. A leaf split
   takes two write waves, because its two halves share a memory.
7. In the cycle after the last write wave is taken, the replaced words
   start to go to deferred free, one a cycle, each held until the allocator
   takes it. The completion is offered in that cycle when no word is to be
   freed and no pass or walk follows, and otherwise two cycles after
   the last word is handed over, or after the walk or the passes that
   follow. The engine does not wait for the wave to
   leave the pipeline. Its bubble passes every memory ahead of any later
   lookup or probe, so the next pass, the walk and the next command all see
   its writes. Neither waits on the take cycle itself, so that no path runs
   from the wave's ready to the completion and free ports. Assertions check
   that neither the completion nor a freed word comes before the cycle after
   the last write wave is taken.

An insert whose leaf has room and a delete that keeps its leaf at least at
the minimum rewrite the leaf in place in one wave. The first insert into an
empty tree writes the leaf and the root table entry in one wave, and the
delete of the last entry writes the root table entry alone.

A deleted start entry held in an internal node is replaced by its
successor (see Split delete for the choice). Lane 0's search passes to the right of the entry and then down
the leftmost children, so the successor is the first entry of lane 0's
leaf once the edit has removed the boundary. A boundary held in an
internal node is found on lane 1's path, in a node that lane 0's path may
or may not share. An insert adds one to its count in place. A delete lowers
it, or, when the boundary ends no other route, the last entry of lane 0's
leaf takes its slot. A shared node is rewritten in the linking wave unless
a cascade rebuilds it. A node off lane 0's path is kept in its own register
and written alone in the first write wave, because it may share a memory
with a node that a split writes. Only its count changes, so lookups see no
difference. A delete in that case is refused when lane 0's leaf falls under
its minimum, because the sibling rebuilt on that side may be the
boundary's node or lie above it.

A new entry takes the value at its address. The leaf edit finds it in the
leaf, and each path capture also keeps, at its rank cycle, the value of an
internal entry at ``s`` with a longer code (lane 0) and of an internal
entry at ``e+1`` (lane 1). A deeper node lies left of the entries above it,
so the deepest match is the one taken, and the leaf's own match wins over
both.

Sibling probe
~~~~~~~~~~~~~

Every probe that decides a delete, the first one of a pass and the one
after a walk, carries a sibling probe of ``{s, L}`` on lane 1, so a delete
that borrows or merges at the leaf has the leaf's sibling in lane 1's
buffer when the probe returns. Lane 1's capture still ranks the words it
reads against ``{e+1, 0}``. Above the leaf lane 1 reads lane 0's path in
the other copy, so the capture finds a boundary held in a node of lane
0's path exactly as a probe of the boundary would. The leaf's sibling is
lane 1's leaf. Inserts never send one, because their boundary path
decides admission, and neither does a probe made again around an
uncorrectable word, which needs both copies of one path.

After the probe the boundary is in one of four places:

- in lane 0's leaf, found by the leaf edit. The leaf counts as shared, as
  it would have been for a probe of the boundary;
- in a node above it on lane 0's path, found by lane 1's capture. This is
  the internal boundary on the start path;
- in the sibling, which makes the delete a split delete;
- elsewhere. The plan sends the probe again, with lane 1 on
  ``{e+1, 0}``, and the delete goes on as before, reading its leaf's
  sibling in a wave when it needs it.

In the engine's unit test (seed 1) 19 of 451 delete decisions probed
again. A route that ends at the all-ones address has no boundary and never
probes again, and neither do the passes of a split delete, which search
one key each.

Lane 1's answer means nothing, so lane 0's stands for it. A delete's leaf
is repaired with the sibling the probe fetches, the right one unless the
leaf is the last child, also when it is read in a wave. Nodes above the
leaf keep the left sibling unless they are a first child. For a leaf in
the middle ``hem_cascade`` hands the join the sibling as the node and the
leaf as its left neighbour, one child further on, which gives the same
nodes and parent.

Lane 1 reads the sibling and the path above it in copy 1 alone. Its taps
are kept from ``hem_maint_ecc`` during the sibling probe, so a word it
reads uncorrectable starts no retry. The capture drops that word, the
sibling counts as missing, and it is read in a wave that returns both
copies.

A sibling read in a wave is taken from lane 0's tap of its stage when the
tap carries the id of one of the engine's waves in flight and the word's
pointer. Each stage is matched on its own tap's id. The taps of two
bubbles never meet in one cycle, because bubbles are a frame apart,
stages three cycles apart, and the sequencer refuses a frame length that
is a multiple of three while more than one wave is in flight, and every
frame length at which its two-bit ids could not tell the waves in flight
apart. No test can therefore show a stage taking another wave's tap, and
an assertion of ``hem_sibling_read`` checks that the valid node taps of a
cycle carry one id.

Range walk
~~~~~~~~~~

The engine hands every value rewrite beyond its one leaf to the range
rewriter. We need a walk when the probes reach different leaves, when lane
0's path holds an internal entry in ``[s, e+1]``, and when a route that
ends at the all-ones address starts in a leaf that is not the last one
(some child index on the path is below its node's count). The walk is
offered only once every write wave of the engine has been taken, and the
engine offers no wave while it runs. Engine waves may still be in the
pipeline when the walk starts, because its first probe follows their
bubbles.

A delete needs no walk when its boundary is held in an internal node on
lane 0's path and no other internal entry on that path has an address in
``[s, e+1]``. Lane 0 then passes just left of the boundary and takes the
rightmost child at every level below it, so every entry of ``[s, e]`` lies
in lane 0's leaf and the leaf edit gives it its value. The delete runs in
one pass from its first probe, with the boundary's predecessor taking its
slot or its count lowered as above. In the top-level random table test
(4K prefixes per family), 110 of the 824 deletes made while the table
loaded had this shape.

.. list-table::
   :header-rows: 1

   * - Command
     - Order
     - Walk
   * - insert, new route
     - structure, write waves, deferred free, walk
     - ``below`` set, value ``(L, next_hop)``
   * - replace
     - walk only, or the leaf rewrite when no walk is needed
     - ``below`` clear, value ``(L, next_hop)``
   * - delete
     - walk, second probe, structure
     - ``below`` clear, the covering route of ``{s, L}``

A delete is decided in full before its walk, so only the walk's own chunks
and the second probe's answer separate the walk from the removal. The
second probe is needed because the walk may have rewritten nodes of the
path that the removal writes back. The decision after it skips the walk
(``walked``), and the delete's internal start entry no longer holds the
value at ``s``, so its left subtree needs nothing more.

A walk that stops before ``to`` ends the step with ``finished`` clear and
the context ``{next_key, phase, value}``. The phase code holds the kind of
walk in bits 1:0 (1 insert, 2 replace, 3 delete) and, in bit 2, whether an
earlier step of the command wrote. The resume grant skips the probe and
goes straight to the walk from ``next_key``. A delete continues with its
second probe once the walk finishes. The route count changes in the step
that writes the route's entries. The frame count of a step runs from its
grant to the step. It is one count: the walk control hands it to the
rewriter with the walk, including the cycle in which the walk is taken,
holds it while the walk runs and goes on from the rewriter's count at the
done. The chunk bound and the charge of the step therefore count the same
frames. The count is ``FRAMES_W`` = 12 bits wide in the walk control, the
rewriter and the engine ports, and saturates at 4,095, while
``WALK_CHUNK.FRAMES`` stays 8 bits (``CHUNK_W``). The derivation of the
width is in the Hematite-LPM interface specification, Partitions.

Uncorrectable words
~~~~~~~~~~~~~~~~~~~

The path captures never take an uncorrectable word. ``hem_maint_ecc`` sits
in ``hem_probe_path`` between the taps and the two captures, and chooses
what each capture sees. In the first probe of a pass every capture
takes its own lane. A lane whose root, node or answer was uncorrectable
makes the engine probe again from ``S_PROBE_WAIT``, with both lanes on that
lane's key. In that probe the capture of the path takes, stage by stage,
its own lane's word, or the other lane's when its own is bad and the other
is clean, and the other capture is neither cleared nor enabled, so it and
the leaf edit keep the first probe's result. Lane 0's path goes first, then
lane 1's. A retry whose two answers both carry the error flag ends the
retries, and the decision then sees the error. A default command probes on
both lanes, and each capture takes the default word from a clean copy.

A sibling read returns both copies in one cycle, and the word stored in
lane 1's buffer is copy 0 unless copy 0 is bad. A read bad in both copies
ends the command in ``S_JUDGE``, before admission, where ``hem_decision``
sets its status and clears the writes it had planned.

A probe answer with its error flag set, a default word or sibling read bad
in both copies, or a walk that stops with ``error``, ends the command. It
completes as ECC error when nothing was written and as partly applied
otherwise, and ``fault_o`` names the VRF in the cycle the completion is
first offered. A partly applied command from a refused admission after a
delete's walk marks the VRF too. A command of a VRF whose map answer is
already faulted completes as ECC error and does not mark it again. The word
that stops the command is reported on ``ecc_event_o``, one event per copy
read uncorrectable, registered once, and the range rewriter reports the
word that stops a walk the same way. Both go to the error log after the
lanes' events. The overflow table has no check bits.

Two-leaf insert
~~~~~~~~~~~~~~~

An insert whose probes reach different leaves, with no boundary held in an
internal node, runs two passes after its first probe, each with a probe of
its own:

1. The first probe decides the command. The split plan applies the
   boundary and then the start entry to both paths, so tree full and the
   words of both passes (``count`` and ``shadow``) are known before any
   write.
2. The boundary pass probes ``{e+1, 0}`` on lane 0 and runs the single-leaf
   flow on it with the leaf edit in its plain mode. The boundary is
   inserted with the value at ``e+1`` and a count of one, or an existing
   boundary in that leaf counts up. No value is rewritten. Admission asks
   for the words of both passes at once, and the release is held back.
3. The start pass probes again and inserts ``{s, L}`` with the boundary
   already counted, whether it stayed in its leaf or the boundary pass
   moved it up as a median. Its pops draw on the words admitted before,
   and the release follows them.
4. The walk over ``[s, e]`` follows as for any insert.

A lookup sees no change from the boundary pass, because the new boundary
carries the value already in force at ``e+1``.

Split delete
~~~~~~~~~~~~

A delete runs in one pass when its two probes share a leaf, or when its
boundary is internal and lane 0's leaf can serve it: the leaf holds the
boundary's predecessor (lane 0 takes the child just left of the boundary
and the rightmost child at every level below), and the leaf stays at its
minimum when the boundary's node is off lane 0's path. Every other delete
is split. The outcome marks it ``split`` with no writes, and the command
goes on as follows:

1. The walk over ``[s, e]`` runs first, as for any delete. A split delete
   that needs no walk of its own still walks, because the passes rewrite
   no value.
2. The start pass probes ``{s, L}``, with the sibling probe on lane 1,
   and runs the single-leaf delete flow on it with no value rewrite. The merge plan,
   sibling reads, admission, cascade, write waves and deferred free are
   those of a one-entry delete. The route count changes in this pass.
3. The boundary pass probes ``{e+1, 0}`` with the leaf edit in its plain
   mode. A boundary that other routes share counts down in place, in its
   leaf or in its internal node. Otherwise it leaves its leaf, or leaves
   its internal node to its successor, the same way.

Each pass is admitted on its own, and its words are released before the
next probe. The start pass goes first, the reverse of a two-leaf insert,
so that the start entry's leaf is repaired from its own siblings as in a
one-leaf delete. Either order keeps lookups unchanged once the walk has
run. A split delete resumed after a walk chunk is decided again from
its second probe, so no pass state is kept across steps. A route that ends
at the all-ones address has no boundary and runs the start pass only.

A removed internal entry is replaced by its successor, not by its
predecessor as the architecture first described. The probe of the entry's
own key passes to the right of it and then down the leftmost children, so
the successor is the first entry of the leaf that probe already holds and
no further probe or read is needed. The predecessor would need a probe of
its own.

Range rewriter
--------------

The range rewriter (``hem_range_walk``) offers its own waves to the
sequencer, and a select in the top gives the sequencer's wave port to either
the engine or the rewriter. The engine offers a walk only once all of its
write waves are taken. From acceptance to the done pulse the rewriter is
busy and owns the port, so the engine's ready is low. At all other times the
engine's waves reach the sequencer unchanged and the engine sees the
sequencer's ready. The scrubber's write detection watches the selected
waves, so it sees the walk's writes too. No engine wave passes through the
rewriter.

The offer hint leaves the rewriter from registers only, in two parts. The
top raises ``wave_soon_i`` of the sequencer during a walk when

- ``wave_soon_o`` is high (a state that offers in the next cycle, or a leaf
  write on offer with a probe, write or read behind it),
- ``wave_valid_o`` is high and the sequencer's ready is low, so the wave
  stays on offer, or
- ``wave_soon_unless_wait_o`` is high and the scheduler's ``others_wait_o``
  is low, so the chunk goes on to its next probe.

This is the hint of the states that offer in the next cycle, exactly. The
chunk length ``WALK_CHUNK.FRAMES`` is registered in the rewriter, so a write
of it takes effect a cycle later.

``hem_range_walk`` holds the batch state machine, the frame count, the waves
in flight and the offer. Its submodules are:

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``hem_walk_path``
     - both lanes' captures, the path view after an error, the missing
       words, the writes still to make and the separator, also registered
       ahead of the leaf
   * - ``hem_walk_rewrite``
     - one per lane in ``hem_walk_path``: each path node rewritten as its
       tap arrives
   * - ``hem_walk_resume``
     - the resume table
   * - ``hem_walk_waves``
     - probe, read and write waves, the leaf write buffer and the wave offer

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Use
   * - ``slot_i``
     - in
     - frame slot, slot 0 counts a frame
   * - ``chunk_frames_i``
     - in
     - ``WALK_CHUNK.FRAMES`` (B), at least 1
   * - ``others_wait_i``
     - in
     - another partition can take the next grant, from the scheduler
   * - ``walk_valid_i``, ``walk_ready_o``, ``walk_i``
     - in, out, in
     - walk request (``hem_walk_req_t``)
   * - ``walk_done_o``, ``walk_rsp_o``
     - out
     - one-cycle pulse once the walk has stopped and its last write wave is
       taken, with ``hem_walk_rsp_t``
   * - ``busy_o``
     - out
     - a walk owns the sequencer's wave port, from the cycle after
       acceptance to the done pulse
   * - ``wave_valid_o``, ``wave_ready_i``, ``wave_o``
     - out, in, out
     - the rewriter's waves, to the sequencer through the top's select
   * - ``wave_soon_o``, ``wave_soon_unless_wait_o``
     - out
     - the two parts of the offer hint from registers
   * - ``wave_id_i``, ``wave_done_i``, ``wave_done_id_i``
     - in
     - wave numbering from the sequencer
   * - ``tap_root_i``, ``tap_node_i``, ``probe_rsp_i``
     - in
     - the lanes' taps and probe answers

Walk
~~~~

The walk goes through ``[from, to]`` in key order, one *batch* at a time.
A batch is one probe wave and the write waves it needs:

1. Lane 0 probes the cursor ``{addr, code}``. When the cursor was taken
   from a separator of the parent of the leaves, or restored from a resume
   row that kept lane 1's key, lane 1 probes the parent's next separator in
   the same wave, which reaches the next leaf, so a batch usually covers two
   leaves. The first probe of a fresh chunk has read no parent yet, so lane 1
   stays idle even when ``{from, 0}`` happens to be a separator.
2. Each lane captures its path by wave id in ``hem_walk_rewrite``. A node is
   rewritten as its tap arrives: the tap is registered, the range, length
   and key compares of all entries run in parallel in the next cycle, and
   the rewritten word, its change flag and the first entry above the probe
   key (and the one after it) are registered in the third. The taps of one
   probe are three cycles apart, so one pipeline serves a lane.
3. Once both answers are in, every node on either path with a change is
   queued for writing, once per node. Lane 1's ancestors are lane 0's, so
   only its leaf is added. The rewriter remembers the pointer it last wrote
   at each stage, and a later batch of the same request skips that node.
4. A write wave takes up to three queued nodes of distinct stages from a
   register that is loaded in the cycle before the offer. The two leaves of
   a batch share a memory and go in two waves.
5. The next cursor is the first entry above the last leaf's probe key in
   the deepest ancestor that has one. The walk ends when there is none or
   its address is above ``to``.

A probe and a write of the same family cannot share a wave, because the
probe reads every stage from the root down in the slots the write would
use. When a batch has writes in its leaves only, we copy the two leaves to a
small write buffer and probe the next batch first. The leaf writes then go
in the frames that the probe spends in the lanes. Writes to an internal node
(the first paths of a walk) are made before the next probe, so that no probe
reads a node with a write still queued.

The next cursor comes from the leaf's ancestors, whose taps arrive three
cycles before the leaf's. We register it and compare it with ``to`` while
the leaf is still in the rewrite pipeline. A lane whose path reached its
leaf with no bad word is judged without waiting for its answer. When the
batch needs no write above the leaves, no bad word was seen and the chunk
is not ending, the next probe is offered in the cycle after the leaf is
rewritten, which is in time for the next slot. Such a batch costs three
frames instead of four. Otherwise the batch goes through the judge and next
steps and costs four frames or more. In the unit testbench (``make test``,
test ``range_walk``, reduced configuration, seeds 1 to 3, walks of 2 to 9
leaves in one chunk) a leaf costs 2.0 to 2.3 frames with no writes and 2.2
to 2.8 frames with every leaf written (5.0 on a walk of two IPv6 leaves).
At the top level a replace over 250 leaves costs 2.65 frames per leaf at
the reset ``WALK_CHUNK`` (test ``top_walk_cover``).

The rewrite of a node is idempotent, and a node is written only when a
value or covering value actually changes. A resumed walk that reads a
node again, or a probe that meets an ancestor already rewritten, therefore
writes nothing.

Chunks
~~~~~~

The rewriter counts every slot-0 cycle from acceptance to the done pulse on
top of the frames that the request brings. At each batch boundary it stops
when that count has reached B or ``others_wait_i`` is set, and then waits
until its write waves have been taken. The done pulse comes once the walk
has stopped and its last write wave is taken, at the earliest two cycles
after that take, whether the walk ends or a chunk stops. Nothing waits for
the last wave to leave the pipeline: the engine's completion, its
next probe and a resumed chunk all follow that wave's bubble through every
memory. A batch boundary comes only after a batch has been judged and
written, so a chunk that stops for another partition has still finished
one node. The flag also holds back the early probe of the next batch, which
would otherwise start a second path. The last batch takes at most nine
frames at full size (one frame for the probe's slot, four until the answers
are judged and four write waves), within the 12 frames that the
specification allows.

With another partition waiting throughout, a walk takes one chunk per
batch. In the unit testbench (seed 3) a wide IPv4 tree of 135 leaves takes
79 chunks that way, and one of 126 leaves takes 21 chunks with B = 12 and
nobody waiting.

The cursor is a full ``{addr, code}`` key, but the engine keeps only the
address (``next_key``). A probe of ``{next_key, 0}`` lands on the leaf
before the separator whenever the separator's code is above 0, so that leaf
would be read again. When many entries share one address, a chunk that
stopped inside that address would even start over at its first leaf on
every resume and might never get past it. Every chunk that stops therefore
keeps the code of its cursor in a resume table:

- The table has one row per partition, with the VRF, family, address and
  code. A VRF belongs to one partition and a partition holds one suspended
  walk at most, so the rows are enough.
- A request looks up its VRF in the cycle after acceptance. In the next
  cycle a row whose address equals ``from`` gives the cursor's code, and the
  row is freed whether it matched or not.
- A chunk that stops writes its cursor into the row of its VRF, or into a
  free row, and reports the cursor's address as ``next_key``, which may
  equal ``from``.
- The row also keeps lane 1's key when the cursor is a separator of the
  parent of the leaves, so the first batch of a resumed chunk reaches two
  leaves like any other batch.
- With no row free (only after a suspended walk was dropped), the resume
  probes ``{next_key, 0}`` and reads the last leaf again, and a chunk whose
  cursor is still at ``from`` goes on until the cursor is above ``from``, as
  the bound above then cannot be kept otherwise.

The lookup adds two cycles to every request.

Replica errors
~~~~~~~~~~~~~~

Each lane reads its own replica and stops below an uncorrectable word.
When a batch meets one, its results are dropped and both lanes probe the
cursor again. Every stage of the path is then taken from lane 0 unless its
word there is bad or was not read, in which case lane 1's word is used.

When the two replicas are bad in different words of one path, a stage can
be left with no good word because the lane with the good replica stopped
above it. We then fetch that word with a maintenance read, which shows both
replicas on the taps, and go down the path one read at a time until every
stage has a good word. The child pointer of each captured word is kept for
this. A stage read bad in both replicas stops the walk with ``error``.
``hem_walk_path`` names that word and the replicas that read it bad, and
the rewriter reports it on ``ecc_event_o``, one event per replica. A root
entry bad in both replicas is reported with its root-table address.

Answer wait
~~~~~~~~~~~

A probe is answered, and a read is done, within the lookup latency of its
wave. The rewriter asserts that it never waits for an answer longer than the
lookup latency plus one frame, and that an answer coming after its path
was judged clean carries no error.

Area and timing
~~~~~~~~~~~~~~~

Each lane keeps a rewritten word, pointer and next entries for every stage,
plus the tap and compare registers. At full size that is about 23,000
flops per lane, and the write wave register and leaf buffer add about
12,000. The deepest cycle is the entry compare: a 64-bit range compare, the
value compare and a 15-input OR. The select of the rewritten word and of
the next entry uses one-hot masks over the 15 entries.

The resume table holds 16 rows of 157 bits at full size, about 2,500 flops.
Its lookup is split over two cycles: the VRF compare and row select, then
the 64-bit address compare. The separator registered ahead of the leaf adds
about 150 flops, and its compare with ``to`` has a cycle of its own.

Allocator
---------

Each class has a free list, a stack in its own memory. A pop takes the top
pointer and hands it out two cycles later. While a class has words
promised, its stack reads the word below the count in every cycle without a
push, so the word of a pop is at the macro output in the cycle after the
request and no input port reaches a stack macro. The list count drops in
the cycle the pop is asked for. In the next cycle the word passes the class
mux into the pointer register, from which ``pop_ptr_o`` leaves. The mux
spans the macros of the whole unit and does not fit in the output budget,
which is why the pointer is registered. A word released in the cycle of a
pop of its class is written at the old count and is the word popped, so it
is taken from a register of the pushed pointer. A release waits in the
cycle after a pop of its class. A freed word waits in the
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

The host read of one entry selects one class's counts of every partition,
about 1.1 ns of logic, which did not fit between an input and an output of
the unit. The allocator therefore registers the select and then the
selected entry, including ``CLASS_FREE`` and ``CLASS_DEFERRED``. The
register file hands over the select as it is being written, so the
allocator's select register changes in the same cycle as the register
file's own, and the entry is registered one cycle later. A read accepted
after the response of an ``ACCT_SELECT`` write therefore sees the new
entry. A reservation or cap write uses the allocator's select register,
and the register file's byte merge reads the registered entry, which the
write order of the register port leaves at least three cycles to settle.
Word counts, pointers into a class and the account fields are
``ALLOC_WORD_W`` (17) bits wide.

Synthesized alone at the slow corner against the unit budget (``make
synth-unit UNIT=hem_alloc``), the allocator has no negative slack in
203,613 cells. Its worst input path, +507 ps, runs from ``pop_class_i``
into a promise count, its worst output path has +871 ps at
``free_ready_o``, the popped word reaches the pointer register from the
macros with +2,295 ps, and the worst path between its own registers has
+1,476 ps. Frees are not held back by an account write
request in its own cycle, because the write's check waits for the sums to
settle after a free, and that keeps ``acct_write_valid_i`` off
``free_ready_o``.

VRF map
-------

The map (``hem_vrf_map``) keeps one word per VRF in a single-port RAM: the
partition, the count of routes, and one tree flag per family that is set
while that family's root is valid. A root is valid exactly while its tree
holds a word, so the tree flags see the words that a partly applied command
leaves without a route count, such as the boundary entry of a two-leaf
insert whose start entry was never written. Four requesters share the RAM
port in turn: the engine's partition query, the host's map read, the host's
map write and the queue of deltas. A map write and a delta are
read-modify-writes that keep the port for their write in the next cycle.

A delta is a route count change, handed over when a command completes, or
a copy of a root-table write. Root writes are taken from the sequencer's
root-table port (``mnt_root_o``) after init, so the writes of the engine
and the scrubber's repairs are both seen, and the init sequence is left
out because the map's own init walk clears every flag. The root table takes
one operation per frame, and a command hands over at most one count change,
so the four-entry queue drains faster than it fills, which an assertion
checks.

A map write is taken only when the count is 0, both tree flags are clear,
and no command for the VRF is queued, suspended or on the engine. A count
change still waiting in the queue counts as a use of the VRF. The tree
flags are taken from the newest root write of the VRF still waiting in the
queue, or else from the RAM word, so a write made right after a delete that
emptied the tree is not refused. The default route and overflow entries
need no flag of their own. Their commands write one word with no later read
that could stop them, so the route count always covers them.

We keep the tree flags in the map word because the map RAM has room for
them. At full size it is tiled from ``fakeram7_2048x39`` macros, and its
word of 24 bits grows to 26, so the flags cost no macro and no flop. Flags
in flops would cost 8,192 registers and a 4,096-way read mux, and reading
the root table itself would take a maintenance slot for every map write.
The price is one read-modify-write of the map port per root write, which is
at most one per frame.

Overflow table
--------------

The overflow table (``hem_ovf_table``) holds the IPv6 routes longer than
/64, one entry per ``{vrf, prefix, len}``. Each lane searches the shared
entries in a pipeline of its own (``hem_ovf_match``), and lane 0 takes the
exact-match probe in the bubble. The result of a query is registered four
cycles after it arrives.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - query registered, the probe in place of lane 0's query
   * - 2
     - VRF and masked prefix compared with every entry, one match bit per
       entry registered
   * - 3
     - a binary tree over the match bits keeps the matching entry of the
       longer length at each node, and the winner's next hop is read from
       the lane's RAM
   * - 4
     - result register

- An entry stores its length as a class, the length less 65 in 6 bits. The
  top 64 prefix bits are always compared, and the mask of the bits below
  is decoded from the class, once for both lanes.
- Two entries that match one key never share a length, so the tree's
  winner is the longest match.
- The next hops sit in a 512 x 20 ``hem_ram_1r1w`` per lane, so a search
  reads only the winner's.
- A write is registered before it lands, as the query is, so a search
  meets the table as it was in the cycle the search arrived. The tree reads
  a second copy of the class, written a cycle after the entry, and the next
  hops are written two cycles after the entry. A tree that picks the word
  written in the same cycle takes the written next hop from a register,
  because the RAM leaves that read undefined.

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
   * - Overflow table entries
     - 1, flops
     - 512
     - valid, VRF, prefix, length class, second length class
   * - Overflow table next hops
     - 2, one per lane
     - 512
     - next hop
   * - Free lists
     - 1
     - per class
     - node pointer
   * - VRF map
     - 1
     - VRFs
     - partition, route count, tree flag per family
   * - Faulted flags
     - 1, flops
     - VRFs
     - one bit

Every array over 4,096 bits is tiled from ASAP7 fakeram macros inside
``hem_ram_sp``, or from fakeregfile macros inside ``hem_ram_1r1w``. Smaller
arrays are flops. Both wrappers share ``hem_ram_rows``, which decodes the
macro row of the read address, registers it one-hot with the read, and
selects the row's macro outputs through an AND-OR mux. The write row decode
stays in ``hem_ram_1r1w``, the only wrapper with a separate write address.

A memory of 192 macros or more (the level stages 6 and 7 at the full
configuration, and the leaf stage at the reduced one) registers the row
select once per macro column, and each column's part of the mux reads its
own copy. The copies are equal, so the read data and its cycle do not
change. They let the layout place each copy beside its column, where one
register per row would drive every mux gate across the die.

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

The flag of the VRF in ``FAULT_VRF`` (``fault_select_i``) goes to the
registers through a flop (``fault_selected_o``), so the 4,096-way select
ends at a register. The flop takes the flag's next state, so it changes in
the same cycle as the flag and the count, and it follows a new selection one
cycle after ``FAULT_VRF`` is written. A host read of ``FAULT_STATUS`` that
waits for the write response of ``FAULT_VRF`` always sees the new VRF.

Scrubber
--------

``hem_scrub`` reads every word of every level memory, the root table and
the default table, in both replicas, through the sequencer's scrubber port.
A scrubber wave carries exactly one operation and no probe: a read
(``MNT_READ``) of one word, or the write-back of one word (``MNT_WRITE``).
The read returns each replica's word on its own lane's tap, already
corrected, with its SECDED outcome.

Walk
~~~~

The walk visits the memories in this order and every word of each from
address 0 upwards:

- the level memories of IPv4 stages 0 to 7, then of IPv6 stages 0 to 7,
  skipping stages without a memory of the family;
- the root table, every IPv4 VRF then every IPv6 VRF;
- the default table in the same order.

Each table is one memory of the walk, with its words numbered
``{family, vrf}``, so the VRF count must be a power of two.

After the last default word the walk starts again at the first memory, and
the pass counter is advanced when the decision for that last word is made.
The overflow table, its entries in flops and its next hops in the lanes'
RAMs, is not scrubbed.

The scrubber holds at most one offer, in registers: a read of the next word
of the walk or a write-back. It raises the offer on its own, keeps it on the
port unchanged until the sequencer takes it, and raises the next one in the
cycle after. With the engine idle a read is therefore taken in every frame,
and up to three reads are in flight. Every read in flight is for the same
memory. A read of the next memory is raised only once every scrubber wave
has finished, so the taps of its reads reach it in distinct cycles and the
tap mux is selected by a register that changes only between memories.

Decision
~~~~~~~~

The decision for a word is made in the cycle after both taps of its read
arrive.

.. list-table::
   :header-rows: 1

   * - Replica 0
     - Replica 1
     - Action
   * - clean
     - clean
     - none
   * - corrected or clean
     - corrected or clean, one at least corrected
     - write back the corrected word to both replicas
   * - uncorrectable
     - clean or corrected
     - write back replica 1's word to both replicas
   * - clean or corrected
     - uncorrectable
     - write back replica 0's word to both replicas
   * - uncorrectable
     - uncorrectable
     - no write, log the word, count it and raise ``IRQ_STATUS.SCRUB``

When a word needs a write-back, every other scrubber read in flight is
discarded and the walk is set back to the word after the one being written
back. A read that was already offered is still taken, because an offer is
never withdrawn, and is discarded like the others. The write-back is
offered after it. The scrubber therefore holds at most one word for
writing, and a discarded read is simply made again.

The tap hit and the SECDED outcomes arrive late on the tap ports, so they
steer none of the word bits. Both lanes' words of the memory being walked
are registered in every cycle, and these lane registers hold from the
decision until the write-back leaves. The word on the port is loaded in
every cycle without an offer, from the good replica's lane while a
write-back waits and as zero otherwise. A write-back is raised only while
one waits and a read only while none does, so the word changes with the
raise of an offer and stays until the offer is taken.

Write-back race
~~~~~~~~~~~~~~~

Up to three waves are in flight and each memory is written at its own
offset in the wave, so an engine write to the word can be taken after the
scrubber's read and still be applied before the scrubber's write-back.
Because both waves meet the memory at the same offset, they are applied in
the order the sequencer took them. The scrubber therefore watches the
handshake of the sequencer's engine port (``wave_valid``, ``wave_ready``
and ``wave`` at the top level, behind the range walk's mux, so walk writes
are seen too) instead of the memory ports.

- Every engine wave taken after the scrubber's read wave is compared, op by
  op, with the word: target, family, stage (node words only) and address.
  A matching ``MNT_WRITE`` marks the word dirty.
- A write-back that is dirty before it is offered is dropped and counted in
  ``SCRUB_DROPPED``. The word is read again on the next pass.
- A write-back is offered only while it is clean, and never in a slot-0
  cycle, because an engine wave taken in that cycle is compared only in the
  next one. The sequencer takes a scrubber wave that writes ahead of the
  engine at the next slot 0, so no engine wave is taken between the offer
  and the write-back, and a write-back on the port never turns dirty.

The engine's ops are registered in the cycle after they are taken and
compared in the cycle after that, which is always before the next slot 0.

Pass time
~~~~~~~~~

A pass reads every word once. With the engine leaving slot 0 idle, the
scrubber reads one word per frame. A change of memory costs two more frames
in the shipped builds (the last read's wave ends 27 cycles after it was
taken, and the first read of the next memory waits for it), one at the
proof size, and each write-back costs about three. The change from the
default table back to the first memory costs three in the shipped builds,
because the last default word is captured 28 cycles after its take,
which holds the next offer for a cycle, and the offer then misses the cycle
before slot 0 in which the sequencer picks the owner of the slot. With the
engine taking every slot 0 the scrubber still reads one word in
``SCRUB_PERIOD`` frames. The figures below are computed from the depths
and this timing. The test ``scrub_reduced`` runs the scrubber unit
testbench at the reduced size and reports 42,812 frames per pass, one
less, because its sequencer model still takes an offer raised in slot 0
itself.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Words per pass
     - Memories
     - Engine idle
     - Engine saturated, period 16
   * - Full size
     - 213,340
     - 16
     - 213,373 frames, 2,133,730 cycles (6.4 ms)
     - about 34.1 M cycles (102 ms)
   * - Reduced
     - 42,780
     - 16
     - 42,813 frames, 428,130 cycles
     - about 6.84 M cycles
   * - Proof
     - 52
     - 6
     - 58 frames, 580 cycles
     - about 8.3 K cycles

Ports
~~~~~

.. list-table:: ``hem_scrub`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous active-low reset
   * - ``slot_i``
     - in
     - frame slot, 0 in the reserved cycle
   * - ``init_done_i``
     - in
     - no wave is offered before init is done
   * - ``enable_i``
     - in
     - ``SCRUB_CTRL.ENABLE``. When low no new read is raised. An offer
       already on the port and a pending write-back are still made
   * - ``clear_i``
     - in
     - one-cycle pulse, clears the counts, the log and the pass count
   * - ``scrub_valid_o``
     - out
     - a wave is offered. Raised from registers, never from
       ``scrub_ready_i``, and held with the wave unchanged until taken
   * - ``scrub_ready_i``
     - in
     - the sequencer takes the scrubber's wave in this cycle if it is
       offered
   * - ``scrub_wave_o``
     - out
     - ``hem_wave_t`` with ``ops[0]`` only, no probes
   * - ``wave_id_i``
     - in
     - the sequencer's ``wave_id_o``, the id of the wave taken in this
       slot-0 cycle
   * - ``scrub_done_i``
     - in
     - the sequencer's ``scrub_done_o``, one pulse when a scrubber wave has
       passed the last stage
   * - ``done_id_i``
     - in
     - the sequencer's ``wave_done_id_o``, valid with ``scrub_done_i``
   * - ``engine_valid_i``
     - in
     - the engine's ``wave_valid``
   * - ``engine_ready_i``
     - in
     - the sequencer's ``wave_ready_o`` to the engine
   * - ``engine_wave_i``
     - in
     - the engine's ``wave``
   * - ``tap_root_i[lane]``
     - in
     - root table taps of both lanes
   * - ``tap_default_i[lane]``
     - in
     - default table taps of both lanes
   * - ``tap_node_i[lane][family][stage]``
     - in
     - level memory taps of both lanes
   * - ``corrected_o``
     - out
     - ``SCRUB_CORRECTED``, 32 bits
   * - ``uncorrectable_o``
     - out
     - ``SCRUB_UNCORRECTABLE``, 32 bits
   * - ``lost_o``
     - out
     - ``SCRUB_LOST``, 32 bits
   * - ``dropped_o``
     - out
     - ``SCRUB_DROPPED``, 32 bits
   * - ``passes_o``
     - out
     - ``SCRUB_PASSES``, 32 bits
   * - ``pass_frames_o``
     - out
     - ``SCRUB_PASS_FRAMES``, 32 bits
   * - ``log_o``
     - out
     - ``SCRUB_LOG`` in its register format
   * - ``lost_event_o``
     - out
     - one-cycle pulse when a word is uncorrectable in both replicas, sets
       ``IRQ_STATUS.SCRUB``

A tap is taken as the scrubber's when both lanes' taps of the memory being
walked are valid and carry the wave id of a scrubber read in flight. Every
scrubber read must give both taps before or in the cycle of its
``scrub_done_i``, which an assertion checks.

Per-VRF counters
----------------

Each lane has one ``hem_vrf_counters``. It keeps a hit, a miss and an error
count per VRF in one word of a ``hem_ram_1r1w`` array (three counts of
``counter_w`` bits, 144 bits at full size). It counts the lane's responses
in the cycle they leave the lane, so both lanes count at full rate. Status
hit and default count as hits, miss as a miss and error as an error. A
response whose VRF is at or above the configured number of VRFs is not
counted.

Update pipeline
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - A
     - response on the lane, array read at its VRF
   * - B
     - read data registered, VRF compared with the two updates ahead
   * - C
     - old word from the array or from a bypass, one count incremented,
       array written
   * - D
     - new word registered, kept for the bypass of the next two updates

An update reads in A and writes in C, so the array alone misses the two
updates ahead of it: the one writing in the next cycle and the one writing
in the same cycle as the read, which the wrapper does not forward. Each
stage-C update takes its old word from the younger matching update in D or
E before the array, so back-to-back lookups of one VRF count exactly. Counts
wrap modulo 2\ :sup:`counter_w`.

Host access
~~~~~~~~~~~

A host request (VRF, and a clear flag) is served in the response bubble:
the cycle in which slot ``lookup_latency() mod frame_len`` is seen, which
is empty on every lane because no lookup is accepted in slot 0. It passes
A, B and C like an update with nothing to add, so it sees every update
ahead of it through the bypass. With the clear flag it writes zero, and the
updates behind it bypass from that zero. The counts before the clear are
returned in D with ``host_done_o``. Both lanes serve one request in the same
cycle, and the register block adds the two lanes.

After reset the unit writes zero to every word, one word per cycle, which
ends long before init. A host request waits for it.

.. list-table:: ``hem_vrf_counters`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - clock and asynchronous active-low reset
   * - ``slot_i``
     - in
     - frame slot
   * - ``event_valid_i``
     - in
     - the lane's ``rsp_valid_o``
   * - ``event_status_i``
     - in
     - the lane's ``rsp_o.status``
   * - ``event_vrf_i``
     - in
     - VRF of that response, carried in the lane
   * - ``host_valid_i``
     - in
     - request, held until ``host_done_o``
   * - ``host_vrf_i``
     - in
     - VRF to read
   * - ``host_clear_i``
     - in
     - zero the VRF's counts at the same point
   * - ``host_done_o``
     - out
     - one-cycle pulse with the counts
   * - ``hit_o``, ``miss_o``, ``error_o``
     - out
     - counts at the snapshot point, ``counter_w`` bits each, valid with
       ``host_done_o``

``hem_lane`` passes the request in on ``ctr_valid_i``, ``ctr_vrf_i`` and
``ctr_clear_i`` and the answer out on ``ctr_done_o``, ``ctr_hit_o``,
``ctr_miss_o`` and ``ctr_error_o``.
