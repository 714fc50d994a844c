Hematite-LPM interface specification
====================================

Hematite-LPM answers longest-prefix-match lookups on two lanes and applies
route commands that software places in rings in host memory. This note
specifies what is seen at the ports and registers. It is the reference for
the testbench and the reference model.

We use these terms throughout:

- A *route* is ``(family, vrf, prefix, length, next_hop)``. IPv4 lengths are
  0 to 32 and IPv6 lengths 0 to 128.
- A *command* inserts or deletes one route.
- A *frame* is ten clock cycles. Its first cycle is the *reserved slot*.

Clock and reset
---------------

There is one clock, ``clk``, and one reset, ``rst_n``, which is asynchronous
and active low. Every port, including both AXI ports, is synchronous to
``clk``.

Internally ``rst_n`` is asserted at once and released through a two-stage
synchronizer, so the block leaves reset on the second rising edge of ``clk``
after ``rst_n`` rises. While the block is in reset no port accepts a
transfer: ``req_ready_o``, ``s_axil_awready``, ``s_axil_wready`` and
``s_axil_arready`` are low, and ``rsp_valid_o``, ``s_axil_bvalid``,
``s_axil_rvalid``, every AXI4 manager valid and ``irq_o`` are low.

Reset clears every register to the value in the register table, empties the
command queues and drops any command in progress. Completions that were not
yet written are lost, and an AXI4 transaction in flight at the reset is
abandoned, so software must not assert reset while the manager port has an
outstanding transaction unless the interconnect is reset with it.

After reset the block runs *init*. It writes every word of every node
memory with an empty node, invalidates every root and default entry, clears
the overflow table, maps every VRF to partition 0, sets every lookup count
to 0 and fills the free lists.
Init takes one cycle per word of the deepest node memory (22,103 cycles in
the reduced configuration and 78,996 at full size, plus a few cycles).
``STATUS.INIT_DONE`` is set when it ends.

- During init both lanes hold ``req_ready_o`` low and no command is fetched.
- The register port accepts accesses from the first cycle after reset,
  including during init. A ring may be configured and enabled during init.
  Fetching starts when init is done.
- The first cycle in which a lane can accept a request is the first cycle
  after init in which it is not in the reserved slot.

Port timing
~~~~~~~~~~~

The block runs at 333 MHz (a 3.0 ns period, with 50 ps of clock
uncertainty). Every port other than ``clk`` and ``rst_n`` is timed against
the rising edge of ``clk`` with the delays below, which are those of the
block's constraints. Each input is driven by a ``BUFx2_ASAP7_75t_R`` and
each output drives 2 fF. The last row is the border inside the block where
the sequencer passes a wave's probes to the lanes without a register, as its
own unit layout times it.

.. list-table:: Port delays from the rising edge of ``clk``
   :header-rows: 1

   * - Ports
     - Minimum delay
     - Maximum delay
   * - Inputs
     - 0 ps: an input may change at the edge
     - 900 ps: an input is stable from 900 ps after the edge
   * - Outputs
     - 0 ps: an output holds its value until the edge, and past it by the
       clock uncertainty
     - 900 ps: an output is stable 900 ps before the next edge
   * - Sequencer probe path (the probes of ``wave_i`` and ``wave_valid_i``
       to ``probe_o``)
     - 50 ps on the probes of ``wave_i``, which reach no register, and 0 ps
       on ``wave_valid_i`` and ``probe_o``
     - 1,800 ps on the probes of ``wave_i`` and 1,650 ps on ``wave_valid_i``
       after the edge, and ``probe_o`` stable 975 ps before the next edge,
       so the lane ingress takes it as arriving at 2,625 ps

The minimum delays at the block's ports are zero on both sides, so a
neighbour that meets the same table holds every border without help from
the other side.

Lookup lanes
------------

Each lane has a request port with ``valid`` and ``ready`` and a response port
with ``valid`` only. The lane types are the package types ``hem_req_t`` and
``hem_rsp_t``, and the top takes them as type parameters.

.. list-table:: Lane ports (index 0 and 1)
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``req_valid_i[l]``
     - in
     - request valid
   * - ``req_ready_o[l]``
     - out
     - the lane accepts a request in this cycle
   * - ``req_i[l]``
     - in
     - request ``{tag[15:0], vrf[11:0], family, key[127:0]}``
   * - ``rsp_valid_o[l]``
     - out
     - response valid, no backpressure
   * - ``rsp_o[l]``
     - out
     - response ``{tag[15:0], status[1:0], length[7:0], next_hop[19:0]}``

A request is accepted in a cycle in which both ``req_valid_i`` and
``req_ready_o`` are high. ``req_ready_o`` does not depend on
``req_valid_i``. It is low in the reserved slot of every frame, during reset
and during init, and high in every other cycle. Both lanes therefore accept
in nine cycles of ten, together, and the reserved slots of the two lanes
fall in the same cycle.

``family`` is 0 for IPv4 and 1 for IPv6. An IPv4 key is held in
``key[31:0]``. An IPv6 key is the 128-bit address with its first bit in
``key[127]``. Bits of ``key`` outside the family's address are ignored. A
``vrf`` at or above the configured number of VRFs is looked up as an empty
VRF and answers miss.

In the proof configuration IPv4 keys are ``key[7:0]``, lengths 0 to 8.
IPv6 tree routes take ``key[127:120]``, lengths 1 to 8, and overflow routes
``key[127:112]``, lengths 9 to 16. A longer length is a bad command.

Every accepted request gives exactly one response on the same lane, exactly
30 cycles (12 in the proof configuration) after the cycle in which it was
accepted, for both families and every status. Responses therefore leave
each lane in request order. A cycle without an accepted request gives no
response 30 cycles later. The tag is
returned unchanged.

.. list-table:: Response status
   :header-rows: 1

   * - ``status``
     - Name
     - ``length``
     - ``next_hop``
   * - 1
     - hit: the longest route of the VRF and family that contains the key has
       length 1 or more
     - its length, 1 to 128
     - its next hop
   * - 2
     - default: no such route, but the VRF has a default route (length 0) in
       this family
     - 0
     - the default route's next hop
   * - 0
     - miss: no route of any length contains the key
     - 0
     - 0
   * - 3
     - error: a word read for this lookup had an uncorrectable error
     - 0
     - 0

A route ``p/L`` contains a key when the first ``L`` bits of the key equal the
first ``L`` bits of ``p``. The longest route that contains the key wins, and
IPv6 routes longer than /64 compete with the shorter ones on equal terms.
The two families of one VRF are separate tables.

Commands
--------

Software writes commands into a command ring in host memory and reads
completions from a completion ring. Each partition has its own pair of
rings. The block fetches commands through the AXI4 manager port, executes
them one at a time in the order of each ring, and writes one completion per
command.

Command format
~~~~~~~~~~~~~~

A command is 32 bytes, naturally aligned, little endian (byte 0 is bits 7:0
of the first 128-bit beat).

.. list-table:: Command
   :header-rows: 1

   * - Bytes
     - Bits
     - Field
   * - 0 to 15
     - 127:0
     - ``prefix``, in the same alignment as a request key
   * - 16 to 19
     - 19:0
     - ``next_hop``. Bits 31:20 are reserved, must be 0 and are ignored
   * - 20 to 21
     - 11:0
     - ``vrf``. Bits 15:12 are reserved, must be 0 and are ignored
   * - 22
     - 7:0
     - ``length``
   * - 23
     - 0
     - ``family``, 0 for IPv4 and 1 for IPv6
   * - 23
     - 7:4
     - ``opcode``, 1 insert, 2 delete
   * - 24 to 31
     - 63:0
     - ``cookie``, returned in the completion

Bits of ``prefix`` beyond ``length`` are ignored. An insert of a route that
exists with the same family, VRF, prefix and length replaces its next hop.

Completion format
~~~~~~~~~~~~~~~~~

A completion is 16 bytes, written in one 128-bit beat.

.. list-table:: Completion
   :header-rows: 1

   * - Bytes
     - Bits
     - Field
   * - 0 to 7
     - 63:0
     - ``cookie`` of the command
   * - 8
     - 7:0
     - ``status``
   * - 9
     - 7:0
     - partition number
   * - 15
     - 7
     - ``phase``. Bits not listed are written as 0

.. list-table:: Command status
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - success
     - the command took effect
   * - 1
     - not found
     - a delete named a route that does not exist. Nothing was written
   * - 2
     - cap exceeded
     - the partition's cap of node words would be exceeded. Nothing was
       written
   * - 3
     - no space
     - a node memory has no free word for the partition. Nothing was written
   * - 4
     - tree full
     - the VRF's tree would need a level above its top. Nothing was written
   * - 5
     - overflow full
     - the overflow table has no entry for the partition, because none is
       free or every free one is held for other partitions' reservations.
       Nothing was written
   * - 6
     - bad command
     - bad opcode, an IPv4 length above 32, an IPv6 length above 128, a VRF
       at or above the number of VRFs, or a VRF not mapped to the ring's
       partition. Nothing was written
   * - 7
     - ECC error
     - an uncorrectable error in both copies of a word was found before the
       first write. Nothing was written
   * - 8
     - partly applied
     - an uncorrectable error in both copies was found after the first write.
       The VRF is marked faulted and the interrupt is raised
   * - 9
     - unsupported
     - never given for a table that only the block has written. It stands
       for a probe that ended without its answer, or a start entry found
       in a leaf that lacks the route's boundary. Nothing was written

A refused command changes no table, no node usage and no route count.

Tree commands
~~~~~~~~~~~~~

A tree command searches its VRF's tree for the start entry ``{s, L}`` and
for the boundary ``{e+1, 0}`` and works on the nodes of those two search
paths. Each non-root node keeps at least ``ceil(F/2) - 1`` entries and at
most ``F - 1``, where ``F`` is the fan-out of the family.

- An insert that overfills its leaf splits it. The node of ``n`` entries
  (one or two over full) keeps ``floor((n - 1) / 2)`` entries on the left,
  moves the next entry to the parent and keeps the rest on the right. A
  full parent splits the same way, up to the root. A root split places a
  new root of one entry in the stage above.
- An insert that would split a root already in the top stage of its
  family (stage 2 for IPv4, stage 0 for IPv6) completes as tree full. The
  boundary entry counts before the start entry, so a node that takes both
  counts both. An insert whose start entry and boundary go to different
  leaves places the boundary first, with any splits it causes, and then
  the start entry. Tree full and the partition's cap are judged for both
  together before either is written.
- A delete that leaves a leaf under its minimum takes the leaf's right
  sibling, or its left sibling when the leaf is the parent's last child. A
  node above the leaves that falls under its minimum takes its left
  sibling, or its right sibling when it is the parent's first child. When
  the node and the sibling together hold at least ``2 * (ceil(F/2) - 1)``
  entries they share them evenly, the left one keeping ``floor((n - 1) /
  2)`` of the ``n`` entries that include the separator from the parent.
  Otherwise the two and the separator merge into one node, and the parent
  loses an entry. A parent that falls under its minimum is repaired the same
  way, up to the root. A root left with no entry is replaced by its only
  child, and a delete of the last entry of a tree leaves the root invalid.
- A deleted start entry held in an internal node is replaced by its
  successor, the first entry of the leaf that its search reaches.
- An insert whose boundary is already held in an internal node adds one to
  its count there. A delete whose boundary is held in an internal node
  lowers its count there. When the boundary ends no other route it is
  replaced by its predecessor, the last entry of the start entry's leaf
  after the delete.
- A new start entry or boundary takes the value in force at its address,
  which an entry at the same address in an internal node also carries.
- A delete that one pass cannot carry out removes its two entries in two
  passes, the start entry first and then the boundary, each with a search
  of its own. The start pass removes the start entry from its leaf, or
  from its internal node, where its successor replaces it. The boundary
  pass then counts the boundary down, and removes it the same way when it
  ends no other route. Either pass repairs the nodes it leaves under their
  minimum as above, up to the root.
- A delete runs in one pass when both of its entries are searched into
  one leaf, or when its boundary is held in an internal node and its start
  entry in a leaf. In one pass a start entry held in an internal node
  takes the first entry left in the leaf once the boundary has gone, which
  must exist. A boundary held in an internal node that ends no other route
  takes the last entry of the start entry's leaf, which must be its
  predecessor, and a boundary held in a node off the start entry's path
  needs the start entry's leaf to stay at its minimum. Every other delete
  takes two passes.

The values of ``[s, e]`` that lie outside the one leaf a command rewrites
are changed by a range walk (see Range walks). A walk is needed when the
start entry and the boundary are searched into different leaves, when an
internal node on the start entry's path holds an entry with an address in
``[s, e+1]``, when a route ending at the all-ones address starts in a
leaf other than the last, and for every delete in two passes. A delete
whose boundary is held in an internal node on the start entry's path, with
no other entry of that path in ``[s, e+1]``, needs no walk, because every
address of ``[s, e]`` then lies in the start entry's leaf. The order keeps
every address's answer changing once:

- an insert writes its entries and splits first and walks after them,
- a replace (an insert of a route already present) is a walk only, or the
  rewrite of its one leaf when no walk is needed,
- a delete walks first, giving the range the deleted route's covering
  value, then searches again and removes its entries, in one pass or in
  two.

Once the walk has run, removing the boundary alone, when no other route
ends at ``e``, changes no answer, because every route that contains ``e``
then also contains ``e+1``. Removing the start entry alone changes none
either, since the entry before it carries the same value. Lookups
therefore see no step between the two passes.

Every delete of a present route completes as success or, when a word reads
as uncorrectable in both copies, as an ECC error or partly applied. A
delete refused by the node memory after its walk or its first pass has
written completes as partly applied.

A command is judged in this order: a bad command, the ECC error, not found,
tree full, then the partition's cap and the node memory.

Range walks
~~~~~~~~~~~

Every tree entry holds the answer for the keys from its own address up to
the next entry. A command therefore changes the answer of every interval
inside its range ``[s, e]`` that the route holds, and does so by a *walk*
over every node, leaf or internal, with an entry whose address is in
``[s, e]``. For a route of length ``L``:

- An insert of a new route gives ``(next_hop, L)`` to every entry in the
  range whose value length is below ``L``, and to the covering value of
  every start entry in the range with a length above ``L`` whose covering
  value length is below ``L``.
- An insert of an existing route (a replace) gives ``(next_hop, L)`` to every
  entry in the range whose value length, or covering value length for a start
  entry longer than ``L``, equals ``L``. It changes nothing else.
- A delete gives the same entries the deleted route's own covering value
  before it removes the route's entries.

A boundary entry keeps its count. Entries that share an address always
carry the same value. A node that needs no change is not written, and every
node that does is written whole in one frame, so a lookup sees each node
either before or after its rewrite. While a walk runs, a key in ``[s, e]``
can be answered with the old or the new route. Once the completion is
written, every lookup sees the new table.

A long walk runs in chunks. Each chunk is one step of the partition. It
ends at the first node boundary after the step has held the update engine
for ``WALK_CHUNK.FRAMES`` (B) frames, counting every frame of the step
(probes and writes alike). It also ends at the first node boundary at which
another partition can take the next grant (see Partitions), so a partition
that becomes eligible during a walk waits for the node in progress rather
than for a whole chunk. With no such partition a chunk runs to B frames.
Either way the step is charged every frame it held. The command is then
suspended with its place in the range, the partition stays eligible, and
other partitions run their steps before the walk goes on. A chunk always
finishes at least one node, so every walk ends. The partition's later
commands wait until the walk has completed. A chunk that resumes may read
again the last node of the previous chunk. Such a node is not written again.

A walk step holds the update engine for at most B + 12 frames, or for the
frames the step brought in plus 12 when those already reach B. Every frame
the sequencer gives to another source is added, and so are 4 frames for each
extra probe or read made to get around an uncorrectable word. These are the
frames of the walk alone. A step that also writes the structure of its
command holds the engine longer, and the longest step ``C`` of the
partition arbiter is given under Partitions. The rewriter keeps
the exact place of each partition's suspended walk, even inside one address,
so the bound holds however many entries share an address.

A walk checks the words it reads as every command does (see Command
reads). A probe of the walk that meets a word bad in one copy is made again
with both lanes on its key.

Rings
~~~~~

A ring holds 2\ :sup:`n` entries for ``n`` from 1 to 15, at a base address
aligned to the ring's size in bytes. A size of 0 gives a ring that never
holds an entry. Indices run from 0 to 2\ :sup:`n` - 1
and wrap.

- The command ring is empty when ``CMD_CONS`` equals ``CMD_PROD``. Software
  writes a command at index ``CMD_PROD`` and then writes ``CMD_PROD`` + 1
  (modulo the size) to the ``CMD_PROD`` register, which is the doorbell.
  Software must keep one entry free, so the ring is full when ``CMD_PROD`` +
  1 equals ``CMD_CONS``.
- The block reads commands in ring order and advances ``CMD_CONS`` past a
  command once both of its beats have been read with an OKAY response.
  ``CMD_CONS`` only tells software that the entry may be reused. It says
  nothing about completion.
- The block writes completions at ``CPL_PROD`` and advances it past the
  completions of a write burst when the burst's write response returns
  OKAY, so a completion can be seen in memory a few cycles before
  ``CPL_PROD`` and ``IRQ_STATUS.CPL`` move. It keeps one entry free and
  writes only to entries that software has read, never to the entry before
  ``CPL_CONS``. Software reads completions and writes the index of the next
  one it will read to ``CPL_CONS``.
- The phase bit of the completions of the first pass over the ring is 1, of
  the second pass 0, and so on. Software clears the ring memory before it
  enables the ring, and a completion is new when its phase bit equals the
  phase software expects.
- A ring is configured while ``CTRL.ENABLE`` of its partition is 0. Setting
  ``ENABLE`` (a write of 1 while it is 0) resets ``CMD_CONS``, ``CPL_PROD``
  and the phase to their reset values. A write of 1 while it is 1, such as
  one with ``RESTART``, resets nothing. Clearing ``ENABLE`` stops new reads.
  Reads already issued still complete, and their commands run and complete.
- Completions not yet written when ``ENABLE`` is set again are written into
  the new ring from its first entry. A burst already in flight to the old
  ring stays there, and an error response to it stops the new ring, after
  whose restart its completions are written into the new ring as well.

The manager port uses INCR bursts of 128-bit beats, ``AxCACHE`` 0 and
``AxPROT`` 0. Partition ``p`` uses AXI ID ``p`` for its reads and its
writes. ``AXI_ID_W`` (4 by default) must be wide enough to hold every
partition number.

- A read takes whole commands, two beats each. It takes as many commands as
  the ring holds beyond those already asked for and as the partition's
  command queue has room for, counting the commands already asked for. The
  queue holds 8 commands in the full and reduced configurations and 2 in
  the proof configuration.
- A read or a write never crosses the end of its ring or a 4 KB boundary.
  Where the commands wrap, two reads are made.
- Completions of one partition that are ready together are written in one
  burst, one beat per completion, with every strobe set.
- Reads of one partition and of several may be outstanding at once, and so
  may writes. The data of reads with different IDs may return in any order
  and interleaved beat by beat, and the block assembles each command from
  the beats of its own ID.
- Software sees commands taken and completions written in ring order
  whatever order the memory answers in.

AXI errors and restart
~~~~~~~~~~~~~~~~~~~~~~

An SLVERR or DECERR response on the manager port stops the partition whose
ring was being accessed. Other partitions continue.

- On a read error, fetching stops at the first beat of the partition that
  has the error response. The command of that beat is not consumed, so
  ``CMD_CONS`` points at the first command whose beats were not all OKAY.
  The rest of that burst and every later read of the partition still in
  flight are dropped, and their room in the queue is given back. Commands
  read wholly OKAY before the error run to their end and their completions
  are still written.
- On a write error, fetching stops too. The completions of the failed
  burst are kept, and every later completion of that partition waits
  behind them, in order, including those of later bursts of the partition
  already in flight, whatever their responses. ``CPL_PROD`` stays at the
  first completion of the failed burst. Part of the failed burst may have
  reached memory, and such completions are written again after the
  restart with the same contents.
- An error response to a read that is already being dropped is ignored.
  An error response to a completion burst of a stopped partition is a new
  error: ``ERROR_RESP`` and ``RING_ERROR`` are set again, and its
  completions are kept as well.
- A read or completion write that the partition offers in the cycle after
  its error response, or a read that it offers in the second cycle after a
  write error response, is still made and treated like one in flight.
- ``ERROR_RESP`` holds the code of the latest error. A RESTART whose write
  is accepted (the later of its two channels) before the cycle of a new
  error response is overtaken by that error, and the partition stops
  again. One accepted in that cycle or later restarts it.
- The partition's ``STATUS.STOPPED`` is set with the response code in
  ``STATUS.ERROR_RESP``, and ``IRQ_STATUS.RING_ERROR`` is set.
- Software restarts the partition by writing 1 to ``CTRL.RESTART``. Fetching
  resumes at ``CMD_CONS`` and the kept completions are written again, in
  order.

A command read wholly OKAY is never dropped by an AXI error, and a dropped
command is read again after the restart. A command is therefore never
executed twice, nor out of ring order, unless software writes it twice.

Partitions
----------

Every VRF belongs to one partition. Only commands from that partition's
ring may change the VRF. After init every VRF belongs to partition 0.

A write of ``MAP_PARTITION`` moves the VRF selected by ``MAP_VRF`` to
another partition. The write is refused, and nothing changes, unless the
VRF is empty and no command for it is queued, suspended or running. A VRF
is empty when it holds no route of any length in either family (so no
default route and no overflow entry) and neither of its trees holds a word
(both roots are invalid). A tree can hold words without a route, when a
command stopped by an uncorrectable word left them behind (see Faulted
VRFs), and the VRF then stays in its partition. A command counts as queued
once both of its beats have arrived. A map write decided while a read of a
command for its VRF is in flight does not count that command, which is then
checked against the new map. A write naming a VRF or a
partition at or above the configured number is refused too, and a read of
such a VRF returns 0. A refused write sets
``MAP_STATUS.REFUSED`` and ``IRQ_STATUS.MAP_REFUSED``. A taken write clears
``MAP_STATUS.REFUSED``. The write response is returned after the decision
is made.

Update bandwidth is shared among partitions by deficit round robin. Each
partition has a weight (``WEIGHT``, 1 to 255) and ``MAX_WEIGHT`` must be
set to the largest weight in use. A command runs as one step, or as several
steps when it rewrites a long range. A partition is eligible while it has a
suspended command, or a queued command with none of its own running and a
completion place (see below). A step that held the update engine for ``f``
frames costs ``f`` times ``MAX_WEIGHT``, which is taken from the
partition's deficit after the step.

The arbiter works in rounds. A round start credits every eligible partition
with its weight, and the round then grants one step to each eligible
partition whose deficit became positive, in rotating order. A partition
that becomes eligible during a round joins the next one. When one round
would leave no eligible partition positive, a single round start credits
``2^k`` rounds at once, with ``k`` the smallest that makes one of them
positive. This fast-forward counts as ``2^k`` rounds. No round starts while
no partition is eligible.

A partition whose queue runs dry loses a positive deficit, but it keeps a
negative one, its debt. Every round start credits each partition that is
not eligible and in debt with its weight once for every round it counts,
up to zero and never above. The debt is therefore repaid in the rounds
that the partition's share would have taken, whether or not it has a
command waiting. A partition that posts one command at a time faster than
its share is held to its weight, and one that stays within its share finds
its debt repaid when its next command arrives. The debt is always less
than one step's charge, so it does not change the grant bound.

The grant bound holds while the weights are unchanged. We use these terms:

.. list-table:: Terms of the grant bound
   :header-rows: 1

   * - Term
     - Meaning
   * - ``C_N``
     - the longest step in frames at ``SCRUB_PERIOD`` = N, scrubber frames
       included (see Longest step below)
   * - ``M``
     - ``MAX_WEIGHT``
   * - ``w``
     - the weight of the waiting partition
   * - ``Q``
     - the number of other partitions that have commands while it waits,
       at most the number of partitions minus 1
   * - ``R``
     - ``ceil(C_N * M / w)``, the round starts that repay a deficit of
       minus one step's charge

A partition that becomes eligible is granted its next step within ``R``
round starts. Each round start lets every other partition run at most one
step, and one more round may be in progress when the partition becomes
eligible, so at most ``Q * (R + 1) + 1`` steps of other partitions run
before its grant, the step running at that moment included. The grant
therefore comes within ``(Q * (R + 1) + 1) * (C_N + 1)`` frames of the
cycle in which the partition becomes eligible, where the added frame per
step is the arbiter's idle time between steps (below). The partition's own
step then takes at most ``C_N`` frames more. For example, with two
partitions at weight 1, ``MAX_WEIGHT`` = 1, B = 16 and no uncorrectable
word, ``C`` = 124, ``C_2`` = 375 and ``R`` = 375, so the grant comes within
377 * 376 = 141,752 frames at ``SCRUB_PERIOD`` = 2.

The bound in steps is proved by k-induction at the proof size, where the
scheduler holds weights and step costs in 3 bits, for every weight, largest
weight and step cost from 1 to 7 and with debts kept. There the scheduler
is the same logic with two partitions and narrower registers, and the bound
depends on the widths only through ``C_N * M / w``. At the full widths
(8-bit weights, 12-bit step costs) ``R`` reaches 1,308 * 255 = 333,540
round starts at weight 1, and a deficit (22 bits) holds minus the largest
charge and the credit of any fast-forward without saturating.

A step that runs no walk holds the update engine for at most
``4 + 36 p`` frames, where ``p`` is the number of probes it makes, plus
every frame in which the engine offered a wave that the sequencer gave to
another source. A bad command makes no probe, a command in one pass one, and
a two-leaf insert or a split delete three, so a structural step takes at
most 112 frames. The 36 frames of one pass are, with the node allocator
answering a pop and taking a freed word within two cycles each:

.. list-table:: Frames of one pass
   :header-rows: 1

   * - Part
     - Frames
   * - probe taken and through the pipeline
     - 4
   * - sibling reads, up to three read waves and their answers
     - 6
   * - admission, including a wait for deferred free
     - 4
   * - word pops (two per level and a new root) and the cascade
     - 10
   * - write waves, up to seven
     - 10
   * - deferred free and the completion
     - 2

A step counts its frames once, from the grant to its completion or
suspension. The engine hands its count to the range rewriter with the walk
and takes the rewriter's count back when the walk is done, so the chunk
bound B counts the frames the step spent before its walk as well. The walk
bound (see Range walks) then holds for the step as a whole, and the frames
before and after the walk give the longest step of each kind:

.. list-table:: Longest step
   :header-rows: 1

   * - Step
     - Frames before the walk
     - Frames after the walk
     - Longest step
   * - structural, no walk
     - none
     - none
     - 112
   * - insert, structure and then its walk
     - up to 112 (three passes)
     - none
     - ``max(B, 112) + 12``
   * - replace, or a walk chunk that is suspended
     - up to 40 (grant and one probe)
     - none
     - ``max(B, 40) + 12``
   * - delete, walk and then its entries
     - up to 40 (grant and one probe)
     - up to 72 (two passes)
     - ``max(B, 40) + 84``

``C`` is therefore ``max(B + 84, 124)`` frames. Every frame that the
sequencer gives to another source while the engine offers a wave is added,
and so are 4 frames for each extra probe or read of a walk around an
uncorrectable word, and 4 frames for each probe that the engine makes again
around one (see Command reads), of which a pass makes at most two. A probe
that decides a delete reads the leaf's sibling on lane 1 (see Command
reads). When it finds the boundary neither in the start entry's leaf, nor
above it on the start entry's path, nor in that sibling, the engine probes
again for the boundary, which adds 4 frames, at most twice in a step. A resumed
step starts its walk within the frames of its grant, so it is bounded by the
same rows.

Without the scrubber's frames, a step holds the engine for at most ``C``
frames, which the rows above give as ``max(B + 84, 124)`` plus 4 for each
probe or read made again around an uncorrectable word, and 4 for each
probe that a delete makes again for its boundary. The first add at most 88
frames (two probes in each of three passes and 16 probes or reads in the
last path of a walk) and the second at most 8, so ``C`` is at most 435 at
B = 255.

The scrubber takes a slot from a step that offers a wave in two cases only:
in the scrubber's own frame, one of every N = ``SCRUB_PERIOD`` frames, and
with a write-back, which goes first in any frame and starts a new period.
Each own frame of the scrubber follows N - 1 frames of the step that hold
neither an own frame nor a write-back. Each write-back needs a read taken
after the previous write-back, either in an own frame of the scrubber or in
a frame that the step left idle. The scrubber therefore takes at most two
frames (an own frame and a write-back) for every N - 1 frames of the step,
or one write-back for every idle frame of the step. That is at most two
frames per frame of the step at N = 2, and one otherwise. With up to three
frames that started before the step, a step holds the engine for at most
``C_N`` frames:

.. list-table:: Longest step with the scrubber
   :header-rows: 1

   * - ``SCRUB_PERIOD``
     - ``C_N``
     - at ``C`` = 124 (B = 16)
     - at ``C`` = 435
   * - 0
     - ``2 C + 1``
     - 249
     - 871
   * - 2
     - ``3 C + 3``
     - 375
     - 1,308
   * - 3 to 255
     - ``2 C + 3``
     - 251
     - 873

A write of 1 to ``SCRUB_PERIOD`` is stored as 2, so these are every legal
period. The frames of a step are counted in 12 bits and charged in full up
to 4,095, above every ``C_N``, so every step is charged the frames it held.

While a partition is eligible and the weights are unchanged, the arbiter
never leaves the update engine for more than one frame without a step
running or a grant offered. That frame is the added frame per step in the
grant bound above.

A walk chunk ends at its next node boundary while another partition can
take the next grant (see Range walks). A partition can take it when it is
eligible and one more visit of the arbiter leaves its credit positive. A
partition that holds no command keeps no positive credit, so one that
becomes eligible during a walk counts unless it is still in debt for its
own last step. One in debt does not count, because ending the chunk would
not bring its turn forward. ``C_N`` still takes the longest step, because a
step that started while no other partition could take the grant may have
held the engine that long and is charged for it.

A partition is eligible only while its completion ring has room for a
completion of every command it has started, and while fewer than the queue
depth (8, or 2 in the proof configuration) of its completions wait to be
written. A partition whose software
stops reading completions stops on its own, and other partitions continue.

Node accounts
-------------

Node memory is counted per node class. Classes 0 to 7 are the IPv6 stages 0
to 7, classes 8 to 15 the IPv4 stages 0 to 7 and class 16 the overflow
table. A class without a memory has no words. Every tree class keeps two
words as the maintenance reserve, and the overflow class keeps none.

Each partition has, per class, a reservation, a cap and a usage count. The
common pool of a class is its depth minus the maintenance reserve minus
every reservation. A partition takes words from its reservation first and
then from the common pool, up to its cap. After reset every reservation is
0 and every cap is the class depth, so every partition can use the whole
pool.

The engine asks for every word a command will take, per class, before the
command writes anything, including every node of a split cascade. Of those
words, the shadow words replace words that the same command unlinks (the
second half of a split, the merged node of a merge, both siblings of a
borrow). For each class with ``n`` words, ``s`` of them shadow, the request
is judged as follows.

- Shadow words take the reserve words first. No other word ever takes a
  reserve word.
- Usage plus ``n - s`` above the cap refuses the command with
  ``CAP_EXCEEDED``. A class whose words are all shadow words is not checked
  against the cap, so a delete is never refused for its cap.
- The words that do not come from the reserve must leave enough free words
  for the unused reservations of the other partitions. If they do not, the
  command is refused with ``NO_SPACE``, unless the words still in deferred
  free would cover the shortfall once they return (returning words refill
  the reserve first). Then the request waits for them and is judged again,
  so it is answered once those words have returned.
- A class whose words are all shadow words is never refused while the class
  could hold them with its deferred words returned. It only waits.
- For the overflow class a refusal for space is given as overflow full, and
  the wait for deferred free applies as to every class.

``NO_SPACE`` takes precedence over ``CAP_EXCEEDED``, so with the reset caps
a command is never refused for its cap. A refused command
writes nothing and changes no count. A taken command is charged ``n`` words
per class at admission, and every word it frees later is credited back to
its partition when the word is handed to deferred free, so ``ACCT_USED``
counts the words a partition holds in the tree.

A reservation or cap write goes to the entry named by ``ACCT_SELECT`` and is
refused, leaving the old value, when any of these holds:

- the partition or the class is outside the configuration,
- a reservation above the class depth or above the partition's cap,
- a cap below the partition's reservation,
- a reservation after which the words in use plus the unused reservations
  of the class, summed over the partitions, would exceed the class depth
  minus the maintenance reserve.

With ``U`` the words used and ``R`` the reservation of each partition, the
last rule keeps ``sum(max(U, R)) <= depth - reserve`` for every class, so
every unused reservation can be allocated. A cap above the class depth is
taken and stored as the depth. A refused write sets ``ACCT_STATUS.REFUSED``
and ``IRQ_STATUS.RESV_REFUSED``, and a taken write clears
``ACCT_STATUS.REFUSED``. The write response is returned after the decision.

``CLASS_FREE`` and ``CLASS_DEFERRED`` show, for the class in
``ACCT_SELECT``, the words on the free list and the words in deferred free.
``ACCT_RESERVATION``, ``ACCT_CAP``, ``ACCT_USED``, ``CLASS_FREE`` and
``CLASS_DEFERRED`` are read through a register, so a read returns the
counts of the cycle before it was accepted. A read accepted after the
response of an ``ACCT_SELECT`` write returns the newly selected entry.
Once deferred free has drained, ``CLASS_FREE`` of every class is back to
the class depth minus the words in the tree.

Scrubbing
---------

Once enabled, a scrubber reads every word of every node memory, the root
table and the default table, in both copies, and repairs what it can. It
uses the reserved slots that the update engine leaves idle, one word per
frame, and goes ahead of the engine in one frame of every ``SCRUB_PERIOD``
frames. ``SCRUB_PERIOD`` = 0 gives it no frame of its own for reads. A word
is read from both copies in the same slot, and the scrubber then acts on
the SECDED outcome of each copy.

.. list-table:: Scrubber action per word
   :header-rows: 1

   * - Copy 0
     - Copy 1
     - Action
     - Counted in
   * - clean
     - clean
     - none
     - nothing
   * - clean or corrected, one at least corrected
     - clean or corrected
     - the corrected word is written to both copies
     - ``SCRUB_CORRECTED``, once per corrected copy
   * - uncorrectable
     - clean or corrected
     - copy 1's word, corrected, is written to both copies
     - ``SCRUB_UNCORRECTABLE``, and ``SCRUB_CORRECTED`` if copy 1 was
       corrected
   * - clean or corrected
     - uncorrectable
     - copy 0's word, corrected, is written to both copies
     - ``SCRUB_UNCORRECTABLE``, and ``SCRUB_CORRECTED`` if copy 0 was
       corrected
   * - uncorrectable
     - uncorrectable
     - nothing is written, ``SCRUB_LOG`` records the word and
       ``IRQ_STATUS.SCRUB`` is set
     - ``SCRUB_UNCORRECTABLE`` twice, ``SCRUB_LOST`` once

A write-back writes the word's own contents again, so lookups see no
change. It is served ahead of the engine in the first reserved slot in
which it is offered, whatever ``SCRUB_PERIOD`` is, and the scrubber's next
frame of its own then comes ``SCRUB_PERIOD`` frames after the write-back. A
read that the scrubber offered before the decision is taken first, and its
word is read again later. A write-back is
dropped when the update engine has written the same word after the
scrubber read it. The engine's later write then stands, and the drop is
counted in ``SCRUB_DROPPED``. A word whose write-back was dropped is read
again in the next pass. Engine writes include those of a range walk, which
reach the memories through the same slots.

The words are visited in a fixed order: the IPv4 node memories of stages 0
to 7, then the IPv6 node memories of stages 0 to 7 (stages without a memory
of the family are skipped), then the root table and the default table,
each with every IPv4 VRF followed by every IPv6 VRF. Within a node memory
the words go up from 0. A pass ends when the last default table word has
been checked, and the walk starts again at the first word. The overflow
table is not scrubbed.

With the engine idle a pass takes one frame per word and about three
frames per write-back. At the full and reduced sizes each of the 16 changes
of memory adds two frames, except the change from the default table back
to the first memory, which adds three. At the proof size each of the 6
changes adds one frame. ``SCRUB_PASS_FRAMES`` counts the first pass from
init, so that pass includes every frame before its first read and has no
change back to the first memory. When the engine offers a wave in every
frame, the scrubber has only its own frames and a pass takes
``SCRUB_PERIOD`` frames per word.

.. list-table:: Words and pass time without write-backs
   :header-rows: 1

   * - Size
     - Words per pass
     - Engine idle
     - Engine saturated, ``SCRUB_PERIOD`` = 16
   * - Full
     - 213,340
     - 213,373 frames, 2.13 M cycles (6.4 ms at 333 MHz)
     - about 34.1 M cycles (102 ms)
   * - Reduced
     - 42,780
     - 42,813 frames, 428 K cycles
     - about 6.84 M cycles
   * - Proof
     - 52
     - 58 frames, 580 cycles
     - about 8.3 K cycles

The scrubber is off after reset and starts when software sets
``SCRUB_CTRL.ENABLE``. Clearing ``ENABLE`` stops new reads. A read that has
already been offered and a write-back that is already waiting are still
made. Setting it again resumes the walk where it stopped.

Lookup counters
---------------

Every lookup response is counted against its VRF: status hit or default as
a hit, miss as a miss and error as an error. Each lane counts its own
responses and software sees the sum of both lanes. A request whose VRF is at
or above the configured number of VRFs is not counted. Counts are 48 bits
wide (8 in the proof configuration) and wrap to 0 after their largest
value. Init sets every count to 0.

Software reads the counts of one VRF through a snapshot.

1. Write the VRF to ``CTR_VRF``.
2. Write ``CTR_CTRL`` with ``SNAPSHOT`` set, or with ``CLEAR`` set to read
   and zero the counts at once.
3. After the write response, read ``CTR_HIT``, ``CTR_MISS`` and
   ``CTR_ERROR`` (``LO`` then ``HI`` in either order).

The snapshot is taken in one cycle *T*, 2 to 11 cycles after the later of
the two write channels of the ``CTR_CTRL`` write was accepted, and
``s_axil_bvalid`` rises 4 cycles after *T*. No lane gives a response in
cycle *T*. The snapshot holds exactly the responses that left either lane
before *T*. With ``CLEAR`` the counts become 0 at *T*, and every
response from *T* on is counted from 0, so a clear loses and repeats no
lookup. A lookup response is therefore counted either in this snapshot or
after it, never partly. The snapshot registers keep their value until the
next snapshot, and ``CTR_VRF`` may change meanwhile. A snapshot of a VRF at
or above the configured number reads 0 and clears nothing. A ``CTR_CTRL``
write during init waits until the counts have been zeroed and returns 0.

Ordering
--------

These rules cover every case where two requests meet on one resource.

- Lookups on one lane are answered in the order accepted. The two lanes are
  independent, and a lookup on lane 0 and one on lane 1 accepted in the same
  cycle see the same table.
- Every lookup sees the table as it was before a command or as it is after
  it, never a mix. A lookup accepted after a completion has been written to
  host memory sees the table with that command applied. A lookup accepted
  while a command is in progress sees either table.
- A command's completion is posted no earlier than the cycle in which its
  last write wave is taken into the pipeline, and never before every earlier
  wave of the command has been taken. It does not wait for that wave to
  leave the pipeline. The wave writes each memory as the bubble of its
  reserved slot passes it, and a lookup accepted after that bubble follows
  it through every stage, so the lookup reads every memory after the write.
  No lookup is accepted in the bubble's own cycle. The rule above therefore
  holds for any lookup accepted after the completion, however soon the
  completion reaches host memory.
- The words that a command's last write wave unlinks are handed to deferred
  free no earlier than the cycle in which that wave is taken, and return to
  their free list at least the lookup latency plus one frame later. Every
  lookup that can still read such a word was accepted before the wave, so
  it has answered before the word can be written again.
- Commands of one partition take effect and complete in ring order.
  Commands of different partitions touch disjoint VRFs and may interleave.
- A map write and a command for the same VRF cannot overlap, because the map
  write is refused while a command for the VRF is queued or running. A
  command fetched after a map write is checked against the new map.
- A scrubber write-back and an engine write of the same word: if the engine's
  write comes after the scrubber's read, the write-back is dropped, so the
  word ends with the engine's contents.
- A lookup response and a counter snapshot of its VRF: the response is in
  the snapshot if it left its lane before the snapshot cycle *T*, and is
  counted after a clear otherwise.
- Two register writes take effect in the order of their write responses.
  A register read returns the value after every write whose response has
  been returned.

Registers
---------

The register port is AXI4-Lite with 32-bit data and a 16-bit address. Every
access completes with OKAY, including accesses to unmapped addresses, which
read 0 and ignore writes. Byte strobes are honoured on writable registers,
and a register keeps and acts on the bits of its fields only, so a value is
judged on its field after the strobed bytes have been merged with the stored
ones. Every other bit reads 0. The software view is ``include/hem_regs.h``.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x48454D01
     - block identifier
   * - 0x004
     - ``VRFS``
     - RO
     - configured
     - number of VRFs
   * - 0x008
     - ``PARTITIONS``
     - RO
     - configured
     - number of partitions
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - bit 0 ``INIT_DONE``
   * - 0x010
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - bit 0 ``CPL`` (a completion was written), bit 1 ``RING_ERROR``, bit 2
       ``MAP_REFUSED``, bit 3 ``ECC``, bit 4 ``RESV_REFUSED``, bit 5
       ``SCRUB``, bit 6 ``FAULT``
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits. ``irq_o`` is high while any enabled status bit is set
   * - 0x018
     - ``MAX_WEIGHT``
     - RW
     - 1
     - bits 7:0, the largest partition weight in use. 0 is taken as 1 and
       reads back as 0
   * - 0x01C
     - ``SCRUB_PERIOD``
     - RW
     - 16
     - bits 7:0, the scrubber is served first in one frame of every this
       many. A write of 1 is stored as 2 and reads back as 2. 0 gives the
       scrubber only the frames the engine leaves idle. A scrubber
       write-back is always served first
   * - 0x020
     - ``MAP_VRF``
     - RW
     - 0
     - bits 11:0, the VRF that ``MAP_PARTITION`` accesses
   * - 0x024
     - ``MAP_PARTITION``
     - RW
     - 0
     - bits 3:0. A write asks to move ``MAP_VRF`` to this partition. A read
       returns the partition of ``MAP_VRF``
   * - 0x028
     - ``MAP_STATUS``
     - RO
     - 0
     - bit 1 ``REFUSED``, the last map write was refused
   * - 0x02C
     - ``RING_STOPPED``
     - RO
     - 0
     - bit ``p`` is ``STATUS.STOPPED`` of partition ``p``

.. list-table:: Account registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x040
     - ``ACCT_SELECT``
     - RW
     - 0
     - bits 3:0 partition, bits 12:8 class. Selects the entry of every
       other account register
   * - 0x044
     - ``ACCT_RESERVATION``
     - RW
     - 0
     - bits 16:0, words reserved for the partition in the class
   * - 0x048
     - ``ACCT_CAP``
     - RW
     - class depth
     - bits 16:0, most words the partition may hold in the class
   * - 0x04C
     - ``ACCT_USED``
     - RO
     - 0
     - bits 16:0, words charged to the partition in the class
   * - 0x050
     - ``CLASS_FREE``
     - RO
     - depth after init
     - bits 16:0, words on the free list of the class
   * - 0x054
     - ``CLASS_DEFERRED``
     - RO
     - 0
     - bits 16:0, words of the class in deferred free
   * - 0x058
     - ``ACCT_STATUS``
     - RO
     - 0
     - bit 0 ``REFUSED``, the last reservation or cap write was refused

Scrubber registers
~~~~~~~~~~~~~~~~~~

The counts saturate at 0xFFFFFFFF.

.. list-table:: Scrubber registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x080
     - ``SCRUB_CTRL``
     - RW
     - 0
     - bit 0 ``ENABLE``. Bit 1 ``CLEAR`` reads 0, and writing 1 clears
       every count from ``SCRUB_CORRECTED`` through ``SCRUB_PASSES`` and
       ``SCRUB_LOG``. An event in the cycle of the clear is counted after it
   * - 0x084
     - ``SCRUB_CORRECTED``
     - RO
     - 0
     - copies found with a correctable error
   * - 0x088
     - ``SCRUB_UNCORRECTABLE``
     - RO
     - 0
     - copies found with an uncorrectable error
   * - 0x08C
     - ``SCRUB_LOST``
     - RO
     - 0
     - words found uncorrectable in both copies
   * - 0x090
     - ``SCRUB_DROPPED``
     - RO
     - 0
     - write-backs dropped because the engine wrote the word
   * - 0x094
     - ``SCRUB_PASSES``
     - RO
     - 0
     - passes completed
   * - 0x098
     - ``SCRUB_PASS_FRAMES``
     - RO
     - 0
     - frames that the last completed pass took, counted from the end of
       the previous pass (from init for the first)
   * - 0x09C
     - ``SCRUB_LOG``
     - RO
     - 0
     - the first word found uncorrectable in both copies since the last
       clear. Bit 31 ``VALID``, bit 30 ``MORE`` (another such word was
       found later), bits 25:24 target (0 node, 1 root table, 2 default
       table), bit 23 family, bits 22:20 stage (0 for the tables), bits 16:0
       the node pointer, or the VRF for the tables

Lookup counter registers
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Lookup counter registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0A0
     - ``CTR_VRF``
     - RW
     - 0
     - bits 11:0, the VRF of the next snapshot
   * - 0x0A4
     - ``CTR_CTRL``
     - W
     - 0
     - bit 0 ``SNAPSHOT``, bit 1 ``CLEAR``. Reads 0. A write with either bit
       set takes a snapshot of ``CTR_VRF``, and ``CLEAR`` zeroes its counts
       at the same cycle. The write response waits for the snapshot
   * - 0x0A8
     - ``CTR_HIT_LO``
     - RO
     - 0
     - snapshot hit count, bits 31:0
   * - 0x0AC
     - ``CTR_HIT_HI``
     - RO
     - 0
     - snapshot hit count, bits 47:32 in bits 15:0
   * - 0x0B0
     - ``CTR_MISS_LO``
     - RO
     - 0
     - snapshot miss count, bits 31:0
   * - 0x0B4
     - ``CTR_MISS_HI``
     - RO
     - 0
     - snapshot miss count, bits 47:32 in bits 15:0
   * - 0x0B8
     - ``CTR_ERROR_LO``
     - RO
     - 0
     - snapshot error count, bits 31:0
   * - 0x0BC
     - ``CTR_ERROR_HI``
     - RO
     - 0
     - snapshot error count, bits 47:32 in bits 15:0

Walk register
~~~~~~~~~~~~~

.. list-table:: Walk register
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0C0
     - ``WALK_CHUNK``
     - RW
     - 16
     - bits 7:0 ``FRAMES``, the frames a walk chunk holds the update engine
       before it ends at the next node boundary. A value of 0 acts as 1 and
       reads back as 0

Partition registers
~~~~~~~~~~~~~~~~~~~

Each partition ``p`` has a block of registers at 0x100 + 0x40 * ``p``.

.. list-table:: Partition registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - ``CMD_BASE_LO``
     - RW
     - 0
     - command ring base, bits 31:0. Bits 4:0 read as 0
   * - 0x04
     - ``CMD_BASE_HI``
     - RW
     - 0
     - command ring base, bits 63:32
   * - 0x08
     - ``CMD_SIZE``
     - RW
     - 1
     - bits 3:0, ``n`` for a ring of 2\ :sup:`n` commands
   * - 0x0C
     - ``CMD_PROD``
     - RW
     - 0
     - bits 15:0, producer index and doorbell
   * - 0x10
     - ``CMD_CONS``
     - RO
     - 0
     - bits 15:0, consumer index
   * - 0x14
     - ``CPL_BASE_LO``
     - RW
     - 0
     - completion ring base, bits 31:0. Bits 3:0 read as 0
   * - 0x18
     - ``CPL_BASE_HI``
     - RW
     - 0
     - completion ring base, bits 63:32
   * - 0x1C
     - ``CPL_SIZE``
     - RW
     - 1
     - bits 3:0, ``n`` for a ring of 2\ :sup:`n` completions
   * - 0x20
     - ``CPL_PROD``
     - RO
     - 0
     - bits 15:0, producer index
   * - 0x24
     - ``CPL_CONS``
     - RW
     - 0
     - bits 15:0, consumer index
   * - 0x28
     - ``WEIGHT``
     - RW
     - 1
     - bits 7:0, arbitration weight. 0 is taken as 1 and reads back as 0
   * - 0x2C
     - ``CTRL``
     - RW
     - 0
     - bit 0 ``ENABLE``. Bit 1 ``RESTART`` reads 0, and writing 1 restarts
       a stopped partition
   * - 0x30
     - ``STATUS``
     - RO
     - 0x8
     - bit 0 ``STOPPED``, bits 2:1 ``ERROR_RESP``, bit 3 ``PHASE`` (the phase
       of the next completion)

Writes to ``CMD_BASE``, ``CMD_SIZE``, ``CPL_BASE`` and ``CPL_SIZE`` while
``ENABLE`` is 1 are ignored. An index written outside the ring is taken
modulo the ring size when it is written, and reads back so.

Lookup-path ECC
---------------

Every word of the level memories, the root table and the default table
carries SECDED check bits, in both lane copies. A single-bit error in a
word is corrected wherever the word is read, so lookups and commands see
the word as written. A double-bit error cannot be corrected.

A lookup that reads a word with a double-bit error in its root table entry,
in any node on its search path or in its default table entry answers with
status 3 (error), whether or not the answer would have used that word. It
never returns a next hop taken from such a word. The error is seen only by
lookups on the lane whose copy holds it, and the other lane answers
normally. Lookups go on reading the word, and every one of them answers
error, until the word is written again by a command, by init or by the
scrubber.

Every corrected and every uncorrectable word read by a lookup is counted,
once per lookup and word, in ``ECC_CORRECTED`` and ``ECC_UNCORRECTABLE``.
The counts stop at 0xFFFFFFFF, and a write of any value to a count clears
it. Reads made by commands are counted here only as described under Command
reads, and the scrubber counts its own in the scrubber registers.

The first uncorrectable error after the log was cleared is recorded in
``ECC_LOG_STATUS``, ``ECC_LOG_WORD`` and ``ECC_LOG_SYNDROME``, and
``IRQ_STATUS.ECC`` is set. The log keeps that error until software writes 1
to ``ECC_LOG_STATUS.VALID``. Later uncorrectable errors set
``ECC_LOG_STATUS.OVERFLOW`` and ``IRQ_STATUS.ECC`` again, and leave the rest
of the log unchanged. When several lookups meet uncorrectable words in the
same cycle, lane 0 comes before lane 1, and within a lane stage 0 to stage 7
come before the root table and the default table, in that order. Errors
found by commands come after those of lookups, copy 0 first. A new error in
the cycle of the clear is logged. The source of a logged error is given as
follows:

.. list-table:: Error sources
   :header-rows: 1

   * - ``SOURCE``
     - Memory
     - ``WORD``
   * - 0 to 7
     - IPv6 level memory of stage 0 to 7
     - node pointer
   * - 8 to 15
     - IPv4 level memory of stage 0 to 7
     - node pointer
   * - 17
     - root table
     - ``family * VRFS + vrf``
   * - 18
     - default table
     - ``family * VRFS + vrf``

``GRANULE`` is the 128-bit granule of the word that holds the error, and
``SYNDROME`` its syndrome, with the overall parity mismatch in bit 8 and
the code position in bits 7:0. For a double-bit error bit 8 is 0 and bits
7:0 are not 0. The granules and the code are described in the
microarchitecture note (section SECDED).

Command reads
~~~~~~~~~~~~~

Commands read the level memories, the root table and the default table
through their probes, the sibling reads of a delete and the probes and reads
of a range walk. Every word read this way is checked. Lane 0 reads copy 0
and lane 1 reads copy 1, so a probe searches each of its two keys in one
copy, and a read returns both copies of its word.

- A probe that decides a delete searches the start entry on both lanes,
  but above the leaves lane 1 takes the leaf's sibling instead of the leaf
  (the right one, or the left one for a last child) and reads it, so the
  delete can repair its leaf without another read. A word that lane 1
  reads uncorrectable on that path, or a sibling it does not reach, is
  read again in a sibling read that returns both copies.
- A word uncorrectable in one copy is taken from the other. A probe that
  meets such a word on the path of one of its keys is made again with both
  lanes on that key, and each word of the path is taken from a copy that
  reads it clean, while the other key keeps the path it has. A sibling read
  or the default word is taken from the clean copy of the same read. A walk
  reads both copies of a word that neither lane reached through clean
  words.
- A word uncorrectable in both copies stops the command, and so does, on a
  probe made again, a word whose one copy was read uncorrectable while the
  other lane had already stopped above it at a word bad in its own copy.
  The command writes nothing more. It completes with ECC error when it has
  written nothing yet, or as partly applied after a write, and its VRF is
  marked faulted (see Faulted VRFs).
- The word that stops a command is counted in ``ECC_UNCORRECTABLE`` once for
  each copy read uncorrectable, and it is logged and raises
  ``IRQ_STATUS.ECC`` as a lookup's error does, with ``REPLICA`` naming the
  copy and ``GRANULE`` and ``SYNDROME`` 0. A word taken from its clean copy
  is not counted.

The overflow table holds no check bits, so its answer to a probe is
always used as read.

Faulted VRFs
~~~~~~~~~~~~

A command stopped by an uncorrectable word (see Command reads) can no
longer trust the tables of its VRF. It marks the VRF faulted, which sets
``IRQ_STATUS.FAULT`` when the flag was clear. While a VRF is faulted:

- every later command for it completes with ``ST_ECC_ERROR`` and writes
  nothing, in both families,
- lookups of the VRF continue and answer as described above,
- map writes of the VRF follow the usual rules, so a VRF whose partly
  applied command left words in a tree (for example the boundary entry of
  an insert whose start entry was never written) is refused a map write
  even once every route has been deleted.

The flag stays set until software clears it by writing 1 to
``FAULT_STATUS.FAULTED`` with the VRF selected in ``FAULT_VRF``. Software is
expected to rebuild the VRF's routes, for example by deleting and
reinserting them, after the clear. Reset and init clear every flag. A clear
and a new fault of the same VRF in the same cycle leave the flag set.
``FAULT_LAST`` names the VRF most recently marked, and ``FAULT_STATUS``
counts the faulted VRFs.

.. list-table:: ECC registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x060
     - ``ECC_LOG_STATUS``
     - RO, W1C
     - 0
     - bit 0 ``VALID`` (write 1 to clear the log), bit 1 ``OVERFLOW``, bit 4
       ``REPLICA`` (the lane, or the copy for a command), bits 12:8
       ``SOURCE``
   * - 0x064
     - ``ECC_LOG_WORD``
     - RO
     - 0
     - bits 16:0, ``WORD``
   * - 0x068
     - ``ECC_LOG_SYNDROME``
     - RO
     - 0
     - bits 8:0 ``SYNDROME``, bits 20:16 ``GRANULE``
   * - 0x06C
     - ``ECC_CORRECTED``
     - RO, write clears
     - 0
     - words corrected on lookups
   * - 0x070
     - ``ECC_UNCORRECTABLE``
     - RO, write clears
     - 0
     - uncorrectable words read by lookups, and copies of words that
       stopped a command
   * - 0x074
     - ``FAULT_VRF``
     - RW
     - 0
     - bits 11:0, the VRF that ``FAULT_STATUS`` bit 0 shows and clears
   * - 0x078
     - ``FAULT_STATUS``
     - RO, W1C
     - 0
     - bit 0 ``FAULTED``, the flag of ``FAULT_VRF`` (write 1 to clear it),
       bits 28:16 the number of faulted VRFs
   * - 0x07C
     - ``FAULT_LAST``
     - RO
     - 0
     - bits 11:0 the VRF most recently marked faulted, bit 31 set once a VRF
       has been marked since reset

A write to ``ECC_LOG_STATUS``, a count or ``FAULT_STATUS`` acts only when
byte strobe 0 is set. A clear that meets a new event in the same cycle is
applied first, so the event is kept.

Tables and capacity
-------------------

Each VRF and family has one B-tree of range endpoints. IPv4 trees have six
levels of nodes with up to 15 entries, and IPv6 trees eight levels of nodes
with up to 7 entries. A route of length 1 to 32 (IPv4) or 1 to 64 (IPv6)
takes one or two entries. IPv6 routes of length 65 to 128 go to a 512-entry
overflow table shared by all VRFs. The default route of each VRF and family
is held apart.

An insert is never refused as tree full while the VRF's tree holds fewer
than 561,734 IPv4 entries (about 280K routes) or 152,914 IPv6 entries
(about 76K routes), when node memory allows. Every non-root node is at least half full after any command
sequence, which means at least 7 entries for IPv4 and 3 for IPv6.

Node memory is sized for the worst spread of the routes over the VRFs. A
level ``k`` above the leaves holds at most ``N / ((m + 1)^(k + 1) - 1)``
non-root nodes for ``N`` entries and a minimum fill of ``m``, plus one root
for each VRF and a reserve of two words.

.. list-table:: Node words per level memory
   :header-rows: 1

   * - Stage
     - IPv4 full
     - IPv6 full
     - IPv4 reduced
     - IPv6 reduced
   * - 0
     - none
     - 4,100
     - none
     - 259
   * - 1
     - none
     - 4,106
     - none
     - 262
   * - 2
     - 4,100
     - 4,130
     - 258
     - 274
   * - 3
     - 4,114
     - 4,226
     - 260
     - 322
   * - 4
     - 4,226
     - 4,612
     - 274
     - 515
   * - 5
     - 5,124
     - 6,178
     - 386
     - 1,298
   * - 6
     - 12,420
     - 12,836
     - 1,298
     - 4,627
   * - 7 (leaves)
     - 78,996
     - 47,788
     - 9,620
     - 22,103

The full size holds 256K IPv4 and 64K IPv6 routes over 4,096 VRFs in 16
partitions. The reduced size holds a 32K-prefix table per family over 256
VRFs in 4 partitions.
