Top-level test plan
===================

The top-level testbench drives ``hem_top`` in the reduced configuration
(256 VRFs, 4 partitions) through its ports only. Every expected value comes
from a transaction-level reference model written from the interface
specification, never from the design. Each test starts from reset with a
random initial state in every flop and runs the whole init (22,103 cycles),
so the suite stays at a few minutes per simulator.

Testbench
---------

.. list-table:: Testbench parts
   :header-rows: 1

   * - Part
     - File
     - Role
   * - Reference model
     - ``dv/tb/hem_ref_pkg.sv``
     - route list per VRF and family, linear longest match, command status
       rules, VRF-to-partition map
   * - Host memory
     - ``dv/tb/hem_tb_axi_mem.sv``
     - AXI4 subordinate holding both rings of every partition, with random
       ready and response gaps, read and write latency with jitter, read
       data of different IDs out of order and interleaved, and SLVERR on a
       whole burst or on one beat
   * - Stimulus
     - ``dv/tb/hem_tb_pkg.sv``
     - commands, lookup keys on and around route ends, random routes from
       the benchmark length histogram
   * - Register driver
     - ``dv/tb/hem_tb_axil.sv``
     - AXI4-Lite manager with random channel delays, and the address phase
       leading the data phase by a cycle in one write of four
   * - Lanes
     - ``dv/tb/hem_tb_lanes.svh``
     - request drivers with random gaps or full rate, response checker,
       ready pattern, accept rate and latency measurement
   * - Host software and monitor
     - ``dv/tb/hem_tb_host.svh``
     - ring setup, doorbells, completion polling by phase bit, and a monitor
       of every host memory access
   * - Tests
     - ``dv/tests/hem_top_tests.svh``
     - directed and random tests

The file list is ``dv/tb/tb.f``, with paths from the repository root, and the
top module is ``tb_hem_top``. ``+TEST=all`` (the default) runs every test in
one simulation, each from its own reset, and ``+TEST=name`` runs one. A run
ends with ``TEST PASSED`` and the line ``N passed, N failed``. Any failure
prints its reason and the same count line, and ends in ``$fatal``.

.. list-table:: Plusargs
   :header-rows: 1

   * - Plusarg
     - Default
     - Effect
   * - ``+TEST=name``
     - all
     - test to run
   * - ``+COMMANDS=n``
     - 150
     - commands per partition in ``random``
   * - ``+MAX_ERRORS=n``
     - 10
     - errors before the run stops
   * - ``+MAX_CYCLES=n``
     - 3,000,000
     - cycle limit of the whole run
   * - ``+TRACE_HOST``
     - off
     - prints every ring read, command write, ``CMD_CONS`` read and
       completion
   * - ``+AXI_RD_LAT=n``, ``+AXI_WR_LAT=n``
     - 2 and 1
     - host memory read and write latency in cycles, set for every test
       (the write latency is the read latency when only that is given)
   * - ``+AXI_JITTER=n``
     - 0
     - each latency spread evenly over plus or minus ``n`` cycles
   * - ``+AXI_MIX_PCT=n``
     - 50 with ``+AXI_RD_LAT``, else 0
     - chance that a later read of another ID goes first, and of a switch
       to another read between beats
   * - ``+AXI_READY_PCT=n``
     - 100
     - chance of ready on AR, AW and W and of a response beat on R and B

Software runs as threads inside the testbench. Register accesses are queued
to one thread that drives the AXI4-Lite port, so accesses from parallel
threads keep their order. Commands are queued per partition to a producer
thread that writes them into the ring when it has room and rings the
doorbell, and a poller per partition reads completions.

Reference model
~~~~~~~~~~~~~~~

Both families are kept left aligned in 128 bits, so one containment rule
serves IPv4 and IPv6. A lookup takes the longest route of the VRF and family
that contains the key, and answers hit, default (only the /0 matches) or
miss. A VRF at or above the configured number always misses.

A command is checked when its completion is stored in host memory. The model
predicts the status against its committed table: bad command (opcode,
length, VRF range, foreign VRF), not found, overflow full (512 entries at
the full configuration, 64 at the reduced one), or success. Success changes
the table; every other status leaves it as it was.

A lookup probes the table once per route length in use, and the model
counts the tree entries of each table as routes come and go (one start
entry per tree route, one boundary per distinct end plus one), so a table
of 32K routes costs no scan per lookup or per command.

A tree command completes as unsupported (status 9), with nothing written,
in the cases that the specification lists under tree commands. They depend
on where entries sit in the tree, which the model does not keep. A test that
runs a command alone judges the cases on the tree as read through the
memories' testbench copies just before the command is rung (see tree checks
below), and the model then takes status 9 only when a case applies. A
delete whose start entry sits in an internal node is taken as a case
whole. Commands that are rung in batches get a looser rule: status 9 is
taken for a new route whose ``[s, e+1]`` already holds a tree entry, and for
a replace or a delete in a table that has held more than one node. Every
test prints how many status 9 completions it saw. ``+NO_SPLITS`` restores
the rule for a design without splits, where status 9 was taken once a table
could need more than its root node.

Lookup checks
~~~~~~~~~~~~~

- Every accepted request is answered exactly 30 cycles after its accept
  cycle, on its lane, with its tag. A response with nothing outstanding, a
  late or missing response and a wrong tag each fail the test.
- ``req_ready_o`` is equal on both lanes, low during reset and init, and
  after init low in exactly one cycle of every ten.
- While a command is in progress a lookup on its VRF and family may see the
  old or the new table. The checker computes the answer under the committed
  table with every subset of the commands in progress applied in ring order
  (prefixes only past six commands that contain the key) and accepts any of
  them. Otherwise exactly one answer is accepted.
- A command is in progress from the edge at which the read of its ring
  entry is accepted on the AXI4 port. No write wave of the command can be
  taken before that edge, so a lookup accepted earlier must see the table
  before it. The testbench cannot see the cycle in which the first wave is
  taken, so lookups between the read and that wave are allowed either
  table.
- A command stops being in progress at the first edge at which its
  completion beat is valid on the W channel, which can come several cycles
  before the host memory stores the write (an address or data handshake
  held back, or a burst of several completions). A lookup accepted at a
  later edge must see the command as its status says: applied for success,
  not applied for a status that writes nothing, and either table for
  partly applied. A lookup accepted at that edge still counts the command
  as in progress. The beat is matched to its command by cookie and by the
  read that fetched it, so a command that software writes again is judged
  afresh.

Host checks
~~~~~~~~~~~

- Reads fall inside an enabled command ring and do not run past its end.
  Writes fall inside an enabled completion ring, every beat with every
  strobe, at the next index, with the right phase, partition and zero
  reserved bits. Completions of one ring may share a burst.
- A command counts as read once its two beats and every beat ahead of them
  in the burst were OKAY.
- Where a test asks for it, reads open at once under one AXI ID all belong
  to one partition.
- Completions of a partition come in ring order, one per command, and only
  for commands that were rung and read. A completion is never written into
  a full ring (the check uses the last ``CPL_CONS`` software wrote).
- Software reads completions by phase bit and must find the same cookie and
  status that the monitor saw written.
- ``CMD_CONS`` always reads an index inside the ring. Software reuses an
  entry as soon as ``CMD_CONS`` has passed it, so a command that the block
  reads again later shows up as a lost or out-of-order completion.
- The memory checks INCR bursts of 16-byte beats, no 4 KB crossing,
  ``AxCACHE`` and ``AxPROT`` of 0, ``WLAST`` on the last beat, that every
  valid holds with a stable payload until its handshake, and that no
  manager valid is high in reset. It returns the data of one ID in request
  order and holds its own R and B payloads until their handshakes.

Reset checks
~~~~~~~~~~~~

While reset is asserted, and until the second rising edge after it is
released, no ready, response valid, manager valid or ``irq_o`` may be high.
Reset is asserted and released between clock edges. A flop whose reset net
starts low at time 0 sees no falling edge in simulation, so the very first
edge is not checked. Requests are held valid across reset and init, and the
first accept must fall in the first cycle that the lanes are ready.

Watchdog
~~~~~~~~

A test fails when no lookup response and no completion has been seen for
40,000 cycles (waits for init and for a stalled ring restart the count), or
when it runs past 3,000,000 cycles (``+MAX_CYCLES``). Every wait for
commands or lookups has its own limit.

Tree checks
~~~~~~~~~~~

Every level memory and the root table keep a testbench copy of each word
written to them. After a command completes, and while no other command of
its VRF runs, the checker walks that VRF's tree through these copies. It
first waits one wave length (27 cycles), because the completion can come as
soon as the last write wave is taken, and that wave writes the leaf stage
that much later. It checks invariants only. Answers still come from the
model.

- Both lanes' replicas of the root entry and of every node are equal and
  known.
- The root sits in a stage of its family, leaves only in stage 7, and every
  child pointer is below the depth of the next stage's class.
- Entries of a node ascend by ``{addr, code}`` and lie between the parent's
  entries on either side of the child pointer. A node holds at most 15
  (IPv4) or 7 (IPv6) entries, and every non-root node at least 7 or 3.
- The tree holds exactly as many entries as the model's routes make, and
  no word is reached twice or belongs to two trees.
- For every tree class, the words of all trees plus ``CLASS_FREE`` plus
  ``CLASS_DEFERRED`` equal the class depth. Deferred free is read before and
  after the free list, and the pair is taken once both reads agree.

The checker also classifies each command by the change of the tree's shape:
a stage that gains a node saw a split, one that loses a node below the old
root saw a merge, a root that moves up or down is a root split or a root
shrink, and two neighbours whose boundary entries both move down (or up)
across a delete saw a borrow from the left (or the right). A delete whose
start entry sits above stage 7 is a delete of an internal entry. These are
the tree tests' cover points.

Tests
-----

.. list-table:: Lookup path
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks and cover points
   * - ``lookup_empty``
     - requests held valid through reset and init, then random lookups with
       random gaps on empty VRFs and VRFs above 255
     - first accept in the first ready cycle, miss everywhere, ready pattern
   * - ``lookup_default``
     - /0 routes in both families, a /0 whose prefix bits are not zero, a /8
       over a default
     - default status and next hop, hit over default, other family misses
   * - ``lookup_host32``
     - /32 host routes at 0.0.0.0, 255.255.255.255 and two adjacent hosts
       under a /24
     - host hits, neighbours fall back to the /24 or miss
   * - ``lookup_v6_64``
     - IPv6 /64 routes under a /48, a /64 at the top and the bottom of the
       space, an IPv4 route in the same VRF
     - /64 hits, families kept apart
   * - ``lookup_ovf``
     - /128, /96 and /65 overflow routes over a /32 tree route, the same
       /128 in a second VRF, a /65 alone and the all-ones /128
     - the longer overflow route beats the tree route, VRFs kept apart in
       the overflow table
   * - ``lookup_adjacent``
     - /25 pairs and a /24 and /23 whose end plus one is the next start,
       adjacent IPv6 /64 and /63
     - shared boundary entries, keys on both sides of each boundary
   * - ``lookup_all_ones``
     - routes ending at 255.255.255.255 and at the IPv6 all-ones address,
       tree and overflow
     - no boundary beyond the end of the space
   * - ``lookup_nested``
     - /8, /16, /24, /32 sharing a start with a /25 and /9 inside, IPv6 /32,
       /48, /64 and /80 sharing a start
     - nested start entries at one address
   * - ``lookup_rate``
     - both lanes at full rate for 4,000 cycles on 8 populated VRFs
     - accept rate exactly 900 per mille per lane and one latency of 30
       cycles, both printed

Every lookup test except ``lookup_empty`` and ``lookup_rate`` then runs the
same route cycle: insert with lookups running, sweep, replace every next
hop, sweep, delete in random order with a sweep after each delete, and a
final delete that must be not found. A sweep sends the start, end, start
minus one, end plus one and a key inside every route of the VRFs, plus
random keys, over both lanes. The route sets are chosen to stay within one
node, so none of these commands may complete with status 9.

.. list-table:: Command path
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks and cover points
   * - ``cmd_basic``
     - insert into an empty VRF and into a leaf with room, replace with
       host bits set, deletes of absent routes, bad opcodes 0, 3 and 15,
       lengths 33, 129 and 255, VRFs 256 and 4095, commands for a VRF of
       another partition
     - not found three times, bad command eleven times, tables unchanged
   * - ``cpl_full``
     - partition 1 with three usable completion entries that software does
       not read, partition 2 running ten commands
     - partition 2 completes; partition 1 writes exactly three completions
       and then none for 2,000 cycles; after draining every command
       completes in order (design review R3)
   * - ``map``
     - map writes to an empty idle VRF, to a VRF with a route, and to a VRF
       whose command waits in a queue behind a full completion ring
     - taken or refused as specified, ``MAP_STATUS.REFUSED``,
       ``IRQ_STATUS.MAP_REFUSED`` and ``irq_o`` set and cleared, a command
       from the old partition is a bad command afterwards (design review R4)
   * - ``map_range``
     - map writes naming VRF 256, VRF 300 and VRF 4095, and map writes of
       empty VRFs to partition 4 and partition 15, then commands on those
       VRFs and a map write in range
     - every write out of range refused with ``MAP_STATUS.REFUSED`` and
       ``IRQ_STATUS.MAP_REFUSED``, nothing moved, a VRF out of range reads
       partition 0, and the write in range is taken
   * - ``map_walk``
     - 150 routes per family in one VRF of partition 1, covering inserts
       and deletes walking in chunks of one frame while partition 2 runs a
       timed stream, and map writes of the VRF for the whole batch
     - every map write refused, at least 10 of them meeting the batch, and
       the walks end as the model has them
   * - ``ring_wrap``
     - 40 commands through an 8-entry command ring and a 4-entry completion
       ring, 40 through 2-entry rings
     - phases over many passes, doorbells of random batch size
   * - ``axi_read_error``
     - SLVERR on the second read of partition 1's ring while partition 2
       runs
     - ``STATUS.STOPPED``, ``ERROR_RESP`` 2, ``RING_STOPPED``,
       ``IRQ_STATUS.RING_ERROR`` and ``irq_o``; ``CMD_CONS`` at the failed
       command; earlier commands complete; after ``RESTART`` every command
       completes once, in order
   * - ``axi_write_error``
     - SLVERR on partition 1's third completion write while partition 2
       runs
     - two completions stored, none after them until ``RESTART``, then the
       kept completion and the rest in order
   * - ``random``
     - 150 random commands per partition on 32 VRFs spread over all four
       partitions, lengths from the benchmark histogram, prefixes that share
       starts and ends with existing routes, /0 and overflow routes, random
       batches and pauses, host memory with 70% ready and 2 to 24 cycles of
       latency, both lanes at full rate
     - old-or-new acceptance, both lanes accepting in 9 cycles of 10 while
       commands run and one lookup latency; insert latency median and 99th
       percentile printed (doorbell to completion, and command read to
       completion) without a target, because each command waits behind up
       to a ring of others
   * - ``cmd_latency``
     - 48 inserts and 48 deletes, one at a time, lanes at full rate
     - median and 99th percentile of insert and delete latency against the
       update target (100 and 600 cycles), doorbell to completion and
       command read to completion; both lanes accepting in 9 cycles of 10
   * - ``reset``
     - reset in the middle of commands and full-rate lookups, then again
       during init
     - outputs quiet in reset, a register read and write and lane requests
       in the first cycle after each reset, registers back at their reset
       values, tables empty, rings work again
   * - ``regs``
     - every register read at reset, read-back, byte strobes, low base bits,
       unmapped addresses, index modulo the ring size, writes while enabled
     - reset values, ``INIT_DONE`` timing of 22,103 cycles plus at most 100
   * - ``isolation``
     - partition 1 floods its ring while partition 2 sends one command at a
       time, at weights 16 and 16, then 255 and 1
     - victim median under flood at most twice the unloaded median (design
       review R7); both lanes accepting in 9 cycles of 10 with one lookup
       latency while the flood runs; at 255 and 1 every victim command
       within the grant bound of the specification (design review R8)
   * - ``weight_idle``
     - one partition alone at weight 1 with ``MAX_WEIGHT`` 1, then 100
     - median at ``MAX_WEIGHT`` 100 at most twice the median at 1
   * - ``many_vrfs``
     - one IPv4 and one IPv6 route in each of the 256 VRFs
     - every insert succeeds, so class depths hold roots spread over every
       VRF
   * - ``ovf_full``
     - a full overflow table (64 routes at the reduced configuration), one
       more, a replace, a delete and the insert again
     - overflow full exactly at the 65th route, a replace still succeeds

Host path at memory latency and the scheduler's debt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests live in ``dv/tests/hem_top_host_tests.svh``, except
``host_stress``, which is in ``dv/tests/hem_top_check_tests.svh`` with
``scrub_grant_writeback``. The long round trip is 200 cycles plus or minus
50 for reads and for write responses, with reads of different IDs out of
order and interleaved.

.. list-table:: Host path and debt
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks and cover points
   * - ``host_rate``
     - partition 0 alone streams 192 inserts of /16 routes, six per VRF so
       that no command splits, first at a round trip of 2 cycles and then
       at the long one
     - completions per 1,000 cycles after the first 16, both printed; the
       long round trip reaches at least 90% of the short one's rate; reads
       of the ring by length printed
   * - ``isolation_latency``
     - ``isolation`` at weights 16 and 16 with the long round trip, the
       victim timed alone and under the flood
     - victim median under the flood at most twice the unloaded median,
       both lanes accepting in 9 cycles of 10
   * - ``axi_read_burst_error``
     - partition 1 with an 8-entry ring is given four commands with one
       doorbell, and one beat of the first, the second, the third or the
       last of them is answered with SLVERR, then the last command before
       and the first after the ring's end; partitions 2 and 3 flood; ready
       and response gaps of 20% (design review R16)
     - the four commands in one read, split only at the ring's end;
       ``RING_STOPPED``, ``STATUS`` and ``IRQ_STATUS.RING_ERROR``; only the
       commands ahead of the bad one complete before the restart;
       ``CMD_CONS`` at the bad command; partitions 2 and 3 complete
       commands while partition 1 is stopped; after ``RESTART`` every
       command completes once and in ring order; no two partitions read
       under one AXI ID at once
   * - ``reset_latency``
     - reset with at least two reads open at the long round trip, a
       register access in the first cycle after it, every ring set up and
       partition 0's rung during init
     - no command read before init ends, every command after the reset
       succeeds, tables empty of the commands before it
   * - ``debt_weight``
     - partition 1 at weight 1 posts its next command as soon as the last
       completes, against partition 2 at weight 16 (``MAX_WEIGHT`` 16)
       flooding the same kind of command (design review R14)
     - over 320 completions of partition 2, partition 1 completes at least
       one and at most (1/16) (n2 + 2) 3/2 + 5/2 commands, the bound the
       test derives from the deficit limits with steps of the two
       partitions within 3/2 of each other
   * - ``debt_victim``
     - partition 2 at weight 1 sends a command every 2,000 to 2,500 cycles
       after the last completion, alone and then against partition 1
       flooding at weight 16 (design review R14)
     - median under the flood at most twice the median alone
   * - ``host_stress``
     - the long round trip with 20% ready gaps; all four partitions post,
       on four VRFs each, a random mix of IPv6 and IPv4 inserts, deletes,
       replaces, covering routes (IPv4 /8 to /12, IPv6 /16 to /40) over
       clustered routes, default routes and overflow routes, in three
       phases that grow the tables past one leaf, mix, and shrink them;
       now and then SLVERR on one beat of the next command written to a
       random ring; now and then a VRF emptied through its partition and
       mapped to another, with a map write of a VRF that holds routes on
       the way; lookups on both lanes all along (design review R12, R16)
     - every lookup against the model with the ordering rule, every
       completion's status, cookie, order and ring place; status 9 never;
       at each stop ``CMD_CONS`` at the first command not read whole and
       ``STATUS`` stopped with SLVERR, then running again after
       ``RESTART``; one restart per read error; map writes taken or
       refused as the model predicts; trees checked after each phase, with
       fewer leaves at the end than after growth; no partition without a
       completion for 150,000 cycles while it has commands, and the test
       within 6 million cycles

.. list-table:: Tree growth and shrinkage
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks and cover points
   * - ``tree_grow_shrink``
     - per family, three rounds of: inserts of spaced routes
       (IPv6 /56 to four levels, IPv4 /24 to three levels) with both lanes
       at full rate on the VRF, fillers and second halves (which share a
       boundary) in random order, a new next hop for every route, every
       route deleted, and the routes left with status 9 deleted again. The
       first round fills everywhere and deletes in random order, the second
       fills the upper half and deletes from the lowest address up, the
       third grows the tree from the highest address down, without fillers,
       by half as many routes again once it has its height, and deletes
       from the highest address down. In the first round, once the tree
       has its height, fillers push the start entry of a route in the
       middle into the leaves' parent and that route is deleted, because
       growth in either address order moves only boundaries up. Then 40
       routes again
     - tree checked after every command; free lists at their init counts
       after init and once both trees are empty; root split, root shrink, a
       split, a merge and a borrow from each side in every stage below the
       highest root, and a delete of an entry held in an internal node
   * - ``tree_random``
     - random table of ``+PREFIXES`` (32,768 by default) per family in one
       VRF, lengths from the benchmark histogram, about one delete for every
       ten inserts, both lanes at full rate, every command rung alone; then
       ``+MEASURED`` inserts and deletes (200) on the loaded table; then the
       table deleted in random order, with the routes left with status 9
       deleted again
     - old-or-new acceptance of every lookup, tree and word accounts every
       ``+CHECK_EVERY`` commands (4,096) and at the end, both lanes
       accepting in 9 cycles of 10 with one lookup latency, latency of the
       load and of the loaded table against the update target as ``TARGET``
       lines, for both families together and for each on its own, with the
       status 9 commands left out and counted
   * - ``tree_many_vrfs``
     - 40 spaced routes per family in each of the 256 VRFs, in address
       order, over all four partitions
     - every insert succeeds, every tree checked, word accounts, class use
       printed, update latency per family printed without a target because
       commands wait behind others of their ring (design review S2)
   * - ``tree_capacity``
     - one VRF per family filled with spaced routes in ascending order
       (``+ORDER=descending`` for the other direction) until an insert is
       refused, then emptied, then 200 routes again
     - the first refusal is no space with a class of the family at four
       free words or fewer, or tree full at no fewer entries than the
       specification's per-VRF figure; the count is printed against that
       figure; free lists at their init counts once emptied; update latency
       per family printed for the fill, in batches and without a target, and
       for the emptying, one command at a time (design review R9)

The tree tests need splits, merges and borrows, and the registers
``CLASS_FREE`` and ``CLASS_DEFERRED``.

Commands over two leaves and internal entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests grow a tree in address order, which leaves every node but the
rightmost of each stage at its minimum, then read the tree through the
memories' testbench copies to aim each command at the entries under test.
A completion with status 9 fails them.
The tree is checked after every command and the VRF is swept after each
group of cases.

.. list-table:: Two-leaf and internal-entry commands
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks and cover points
   * - ``tree_two_leaf``
     - an IPv4 tree of three levels and an IPv6 tree of four
       (``+LEVELS_V4``, ``+LEVELS_V6``); for a separator in each stage from
       the root down to the leaves' parents, the leaves on either side are
       filled to 15 or 7 entries with routes inside them, then the shortest
       route whose start entry and boundary fall on either side of the
       separator is inserted
     - success, two more leaves after the command, one such insert per
       stage and family
   * - ``tree_shared_parent``
     - the same insert under a parent one entry short of full, per family,
       with the parent as the root of a two-level tree and as the rightmost
       parent of a three-level tree, both grown from the grouped table below
       so that the separator is a start entry and the insert starts at its
       address with a shorter length (design review R6)
     - success, the root or the parent split in the same command, tree
       entries equal to the model's (no stale boundary)
   * - ``tree_internal``
     - per family a grouped table: every 16 units (a /24, or a /48 holding
       a /56) a covering route over the first eight, routes at units 2, 4,
       6, 10 and 12, and a longer route sharing the start of unit 2 in odd
       groups (a route at unit 14 in even groups), grown to three (IPv4) or four (IPv6) levels and four groups
       more; then, twice, one command of each case below aimed at entries
       found in internal nodes. The two-leaf delete runs in a second tree
       per family, of spaced routes grown in address order until the root
       holds six entries. A route over a separator of the root is inserted
       and its two leaves are set to their minimum. The start leaf's left
       sibling is held at the minimum the first time, so the start leaf
       merges, and two above it the second time, so the start leaf
       borrows and keeps one to spare for the boundary leaf, which then
       borrows too
     - success and a cover point per case and family: a replace whose
       start entry is internal, an insert sharing an internal boundary, a
       delete of an internal start entry holding the value at its address,
       one under a longer route, a delete of an internal boundary that ends
       no other route with its predecessor in the start entry's leaf, one
       that lowers its count, and a delete from two leaves at their minimum
       repaired by a merge (one leaf fewer after it) and by a borrow (as
       many leaves after it); a delete with both entries
       internal, and one of a lone internal boundary whose predecessor sits
       in another leaf, are counted when met and must succeed, and so is an
       insert, in the second round only, of a route one bit shorter at the
       start of a route whose start entry is internal, after which every
       entry's value and covering route are checked against the model. A delete that must
       move a leaf entry into an internal node from an empty leaf needs a
       leaf minimum of one entry, so it is left to the update-engine test at
       the proof size
   * - ``tree_ecc_partial``
     - per family, a route on each of 96 adjacent units, so that the
       boundary at unit 64 sits in an internal node, a route covering units
       0 to 63, and two flipped bits planted in both replicas of the leaf of
       unit 32; a delete searched into the leaf, an insert into the faulted
       VRF, then (flag cleared) a delete of the covering route; in a second
       VRF the same table without the covering route, then its insert
       (design review R5)
     - ECC error (7) for the first two and partly applied (8) for the walks;
       ``FAULT_STATUS``, ``FAULT_LAST``, ``IRQ_STATUS.FAULT`` and ``irq_o``
       when a VRF is newly marked; lookups through the leaf answer error and
       every other key of the VRF gives its answer from before or after the
       command

Every test that measures a target of the requirements fails when the
target is missed, and prints a ``TARGET`` or ``MEASURE`` line with "met" or
"MISSED". The figures are those of the requirements:

- both lanes accept in 9 cycles of 10 while updates run (``lookup_rate``,
  ``random``, ``cmd_latency``, ``isolation``, ``walk_isolation``,
  ``tree_random``), counted as at least 9 accepts in every whole frame of
  the window,
- every lookup takes the same latency of at most 40 cycles, in order and
  none lost (the same tests, and the per-lookup checks of every test),
- the update median is at most 100 cycles and the 99th percentile at most
  600, doorbell to completion and command read to completion
  (``cmd_latency``, ``walk_latency``, ``tree_random``),
- the victim's median under a flood stays within twice its unloaded median
  (``isolation``, ``walk_isolation``), and its reservation is allocated in
  full during the flood (``walk_isolation``, ``acct_reservation``).

An empty set of samples fails as well. The update target is stated for a
random table of 32K prefixes per family, which only ``tree_random`` under
``make test-long`` loads. The other tests hold their commands to the same
figures.

Range walks
~~~~~~~~~~~

These tests place covering routes over populated ranges, so that a command
must rewrite values in many nodes. Both lanes run at full rate throughout,
half of the lookups inside the covering ranges, and each lookup must give
its answer from before or after the command in progress.

These tests still accept status 9 for the deletes that an earlier
version of the specification left unsupported, which the design now
carries out in two passes: start entry and boundary searched into different
leaves with the boundary not held in an internal node, both entries
internal, a leaf entry to move up from a leaf left empty, and an internal
boundary ending no other route whose predecessor is not the last entry of
the start entry's leaf after the delete. An insert is never unsupported. A
delete sent alone on its VRF is judged on the tree before it, read through
the memories' testbench copies, with both searches followed down to a
leaf. A delete queued behind other commands of its VRF may take status 9
whenever its route has a boundary entry. Populations and the timed
commands of other partitions share no address range with another route,
so their searches end in one leaf and status 9 fails them.

After each command the tree is checked as in the tree tests, and every
entry is compared with the model. Its value must be the longest tree route
that contains its address, and a start entry's covering route the longest
tree route shorter than its own that contains its start. The populations
are /24s (or /48s) spread evenly over the covering range, each one unit
above an even step, so that no two routes of a population share an
address and none shares one with a covering route.

.. list-table:: Range walk tests
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks and cover points
   * - ``walk_cover``
     - 1,000 /24s under 10.0.0.0/8 (``+WALK_ROUTES``), then the /8
       inserted, replaced, deleted and inserted again
     - success, values and a sweep after each command
   * - ``walk_nested``
     - 150 routes per family, then three nested covering routes per family,
       two sharing a start and two sharing an end (10.0.0.0/8, /10 and
       10.32.0.0/11; 2001:db8::/32, /34 and 2001:db8:2000::/35), inserted
       in each of the six orders and deleted in each of the six orders
     - values after every command, a sweep after each group
   * - ``walk_edges``
     - /8, /4 and /1 ending at 255.255.255.255 over routes near the top and
       the /32 at the top; the two /9 halves of 10.0.0.0/8, the /8 over
       them and 11.0.0.0/8 after it; the same shapes in IPv6 (ffff::/16,
       fff0::/12 and 8000::/1 over the /64 at the top, the /33 halves of
       2001:db8::/32); replaces of covering routes
     - values and a sweep after every command
   * - ``walk_chunk``
     - ``WALK_CHUNK`` read after reset, then B set to 1, 0, 3, 255 and 16;
       for each, an insert of 10.0.0.0/8 over 150 routes, an insert of
       10.192.0.0/10 behind it and the delete of the /8, rung together,
       while partitions 2 and 3 send timed commands one at a time
     - reset value 16 and read-back, completions in ring order, values
       after the batch, every timed command within the grant bound
   * - ``walk_reset``
     - a walk at B = 1 over 500 routes, reset 200 to 3,000 cycles after its
       command was read
     - ``WALK_CHUNK`` back at 16, keys on and around every seventh old
       route miss after init, a new load and a walk give the model's
       values, word accounts
   * - ``walk_axi_error``
     - a walk at B = 1 over 500 routes while partition 2 runs, then two
       commands behind it, whose read is answered with SLVERR
     - the walk completes and its completion is written while the ring is
       stopped; ``STATUS`` and ``CMD_CONS`` at the failed command; after
       ``RESTART`` the two commands run once
   * - ``walk_grant``
     - 10.0.0.0/8 inserted and deleted at B = 16, then inserted at B = 4,
       over 10.0.0.0/9, 10.128.0.0/9 and 2,000 /24s, while partition 2
       times one command at a time (design review R2)
     - every command of partition 2 within the grant bound; the walk time
       and the commands of partition 2 meanwhile printed
   * - ``walk_weights``
     - eight walks of 10.0.0.0/8 over 600 routes by partition 1 at weight
       255 and then 1, ``MAX_WEIGHT`` 255, while partition 2 times commands
       at weight 1 and then 255 (design review R8)
     - every command of partition 2 within the grant bound
   * - ``walk_latency``
     - 1,000 random routes per family from the benchmark histogram in one
       VRF, then 100 covering routes of random table routes (one to eight
       bits shorter, drawn again while unsupported), each inserted and
       deleted alone (design review R11)
     - values, and the median and 99th percentile of covering inserts and
       deletes at most 100 and 600 cycles (``TARGET`` lines)
   * - ``walk_isolation``
     - partition 1 keeps its ring full with inserts and deletes of
       10.0.0.0/8 over 300 routes and inserts that split leaves, at the
       weight of partition 2 (16); partition 2 reserves 16 IPv4 leaf words
       beyond those it holds, and an idle partition reserves all but 8
       words of the pool; partition 2 then inserts into 16 new VRFs
     - median of partition 2 under the flood at most twice its unloaded
       median (design review R7); both lanes accepting in 9 cycles of 10
       during the flood; every command of partition 2 succeeds and its leaf
       words reach its reservation

The deletes of most covering routes below the top of the address space
have their boundary in another leaf than their start entry, so they are
unsupported. The tests of chunks, reset, AXI errors, the grant bound,
weights and isolation therefore run with ``+WALK_AT_TOP``, and
``walk_cover`` and ``walk_nested`` run both ways (``_top`` in the test
list). The covering
routes and their populations then move to the top of the address space:
255.0.0.0/8 and its /9 and /10 parts over /24s in 255.0.0.0/8, and in
``walk_nested`` 128.0.0.0/1, 255.0.0.0/8 and 255.192.0.0/10, with
8000::/1, fff0::/12 and ffff::/16 over /48s in ffff::/32. Every covering
route then ends at the all-ones address and has no boundary entry, so its
range spans many leaves without a boundary in a leaf other than the one
of its start entry.

The grant bound is checked as the time from doorbell to completion of a
timed command. Such a command waits at most ``ceil(C / w)`` rounds, each
lasting the sum over the other active partitions of their weight plus
``C`` frames, with one frame in 16 more for the scrubber, and then runs its
own step of at most ``C`` frames. We add 300 cycles for the doorbell, the
fetch and the completion write. The specification gives no figure for
``C`` with walks. We take the larger of B and 12 frames (the structural
part of a command), plus 10 frames for the node a chunk has in hand when
it reaches B and the waves still in flight.

Deletes of every shape
~~~~~~~~~~~~~~~~~~~~~~

Every delete of a present route must succeed, so status 9 fails these
tests. Each case gets a VRF of its own, with a tree grown in address order
to two levels, or three where the case needs leaves under different
parents, so that a failed case leaves nothing behind for the next. We shape
the tree with fillers read from the testbench copy of the tree:

- A filler is a route of two addresses packed at one end of a gap between
  two entries of a leaf. It raises that leaf by two entries, and a host
  route that shares a boundary raises it by one.
- To move an entry into the parent, fillers go below it until it sits where
  the next split takes its middle entry, then above it until the leaf
  overflows.
- To lower a leaf by one, a host route is added and a route with both
  entries in the leaf is deleted.

The shape is read back before the delete and printed. A set-up that misses
its case is noted, and the cover points decide. The delete under test runs
alone with both lanes at full rate, half of the lookups on the start, the
end, the start minus one, the end plus one and a key inside its range and
inside the block two lengths shorter. Every answer must come from the table
before or after the delete. The tree check runs after every command, the
check of every entry's value and covering route after every delete, and the
word accounts at the end of each test.

.. list-table:: Delete shapes
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks and cover points
   * - ``delete_two_leaf``
     - per family, a route inserted over a separator of the leaves' parent,
       so that its start entry and boundary sit in two sibling leaves; the
       two leaves and their siblings then set for each case: neither leaf
       under its minimum; the start entry's leaf under and borrowing from
       its left sibling, from its right sibling as a first child, or
       merging; the same three for the boundary's leaf, the right borrow
       with the leaves under different parents; both under, with sibling
       leaves and with leaves under different parents
     - success; the number of leaves and the count of every leaf involved
       as the repair rule gives, with the start pass before the boundary
       pass where the two leaves repair with each other; a cover point per
       case and family, and one for leaves under different parents
   * - ``delete_root_shrink``
     - per family, a covering route (10.0.0.0/8, 2001::/16) inserted first
       and spaced routes inside it until the tree has two levels, and in a
       second VRF three levels, where the last route inside is deleted so
       that the right half of the tree is at its minimum; then the
       covering route is deleted, which leaves the first leaf under its
       minimum beside a sibling at its minimum
     - success, and the root one stage lower after the merges climb to an
       empty root, at two and at three levels
   * - ``delete_both_internal``
     - per family, two routes with both entries in one leaf and two routes
       over a separator of the stage above the leaves' parents, each with
       its start entry and boundary moved into internal nodes by fillers
     - success; cover points for both entries in one internal node and in
       two
   * - ``delete_move_up``
     - per family, twice each: a start entry moved into the parent and its
       successor's leaf brought to its minimum; a lone boundary moved into
       the parent with its predecessor's leaf, the start entry's, at its
       minimum
     - success; cover points for each, and an IPv6 leaf of three entries
       that gives up two. A leaf left with no entry needs a minimum of one
       entry, which only the proof size has, so that case is left to the
       update-engine unit test
   * - ``delete_boundary_far``
     - per family, four routes over a separator of the leaves' parent, each
       with its lone boundary moved into the parent from the leaf right of
       the separator, so that its predecessor stays in that leaf, and the
       start entry's leaf at two over its minimum or at its minimum
     - success; cover points for the start entry's leaf kept and under its
       minimum
   * - ``delete_boundary_off_path``
     - per family, four routes over a separator one stage above the leaves'
       parents, each with its boundary moved into the parent on the far
       side and the start entry's leaf brought to its minimum; the boundary
       ends the route alone, or a host route at the route's last address
       shares it and is deleted after
     - success; cover points for a lone and a shared boundary
   * - ``delete_shared_boundary``
     - per family, a host route at the last address of a route, so that the
       two share a boundary, held in the start entry's leaf, in another
       leaf (with the start entry's leaf at its minimum) or in an internal
       node; the longer route deleted first, or the host route first
     - success of both deletes; a cover point per place and order
   * - ``delete_random``
     - two VRFs, per family eight clusters of a /16 (IPv4) or /32 (IPv6)
       with six routes nested up to eight bits longer, each with an
       adjacent route, a second half sharing its end, a longer route
       sharing its start or a host route at its end, and one cluster at the
       top of the address space, about 110 routes per table; inserted in
       random order and deleted in random order, twice
     - success of every command; tree checked after every command and
       values with the table loaded; every tree empty and every free list
       back at its init count once deferred free has drained, after each
       emptying; merges, borrows and root shrinks seen in both families

Sibling probes, replica errors and the map rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests live in ``dv/tests/hem_top_update_tests.svh``. A delete under
test removes a route of two addresses that sits between two entries of a
leaf held one over its minimum, so that it leaves the leaf one under and
needs no walk. The leaf is its parent's first child, whose only sibling is
the right one, or its last child, whose only sibling is the left one, so
the sibling does not depend on which one the repair rule prefers. The
sibling is held at the minimum for a merge and two over it for a borrow.
Leaf counts are set in steps of known size (a filler pair, a host route, the
delete of a route whose boundary is shared, the delete of a route with both
entries in the leaf). The repair is read back from the change of the tree's
shape and must be the planned one.

.. list-table:: Update path tests
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks and cover points
   * - ``delete_sibling``
     - per family, a tree grown in address order to two levels with four
       root entries; deletes that borrow from the right sibling, from the
       left sibling and that merge on either side, mixed with a covering
       insert and its delete that walk; the root grown to one short of full
       and a route over one of its separators inserted into two full
       leaves, first with the partition's cap of the leaves one word short
       of the two new leaves and then with its cap of the parents at the
       words in use, then with the caps restored, so that both leaves and
       the root split; at three levels the
       same mix with a second two-leaf insert under the rightmost parent
       one short of full, and merges that leave that parent under its
       minimum. Both lanes look up at full rate throughout, half of them on
       the route under test, its leaf and its sibling. Completion writes
       are held back at random on the address and data channels
     - every answer from the table before or after each command; the two
       inserts at a cap refused as cap exceeded with ``ACCT_USED`` and the
       tree unchanged; success of every other command; tree, values and
       word accounts after each phase;
       lowest node fill per stage; the count of each kind of delete under
       test and of every leaf repair seen in the tree copy, and a cover
       point per family for borrow right, borrow left, merge and a two-leaf
       insert refused at a cap
   * - ``ecc_sibling_replica``
     - per family, for the replica of lane 1 and then of lane 0, a delete
       that merges at the leaf with two flips in that replica of the
       sibling (a first child, whose sibling is the right one), and one
       with the flips in that replica of the root above a last child
     - success; one leaf fewer; lookups on the damaged lane whose search
       reads the word answer error outside the delete's window, and at
       least one does; every other answer from the model;
       ``ECC_UNCORRECTABLE`` equal to the lookups that answered error, the
       log naming the lane, the memory and the word, ``IRQ_STATUS.ECC`` set,
       and no faulted VRF
   * - ``map_partial``
     - per family, a route whose start entry and boundary fall in two
       leaves with a whole leaf between them, which holds flips in both
       replicas, so that the insert stops in its walk after its first
       write; the testbench then takes its flips back out through the
       RAM's port, clears the fault and deletes every route of the model;
       a map write of the VRF to partition 1; then a map write of an empty
       VRF there and back
     - partly applied with the VRF faulted and the interrupt; every delete
       a success; the model empty and the root still valid; the map write
       refused with ``MAP_STATUS.REFUSED`` and ``IRQ_STATUS.MAP_REFUSED``,
       ``MAP_PARTITION`` unchanged, every ``ACCT_USED`` of partitions 0
       and 1 unchanged, no new faulted VRF, and the empty VRF's map writes
       taken

Design review cases
-------------------

.. list-table:: Design review coverage at the top level
   :header-rows: 1

   * - Case
     - Test or plan
   * - R1 per-VRF counters
     - ``counters``, ``counters_init`` and ``counters_error``
   * - R2 walk chunk bound
     - ``walk_grant`` (every command of a second partition timed against
       the grant bound while 255.0.0.0/8 is walked over 2,000 routes), and
       the timed partitions of ``walk_chunk``
   * - R3 full completion ring
     - ``cpl_full``
   * - R4 map refusal
     - ``map``, and ``map_partial`` for a VRF with no route whose tree still
       holds words
   * - R5 uncorrectable error after the first write
     - ``tree_ecc_partial``, and ``ecc_command``, ``ecc_delete_borrow``,
       ``ecc_delete_merge`` and ``ecc_replace_default`` before the first
       write
   * - R6 two insertions on one path
     - ``tree_shared_parent`` and ``tree_two_leaf``, and the tree checks of
       ``tree_random`` and ``tree_grow_shrink``
   * - R7 isolation
     - ``isolation`` and ``walk_isolation``, which fail when the target is
       missed
   * - R8 grant bound at extreme weights
     - ``isolation`` (check against the bound, with the longest unloaded
       command as the step cost), and ``walk_weights`` with walks of B
       frames at weights 255 and 1 both ways round
   * - R9 tree full at the stated entry count
     - ``tree_capacity`` and ``tree_capacity_down`` (``make test-long``)
   * - R10 word ownership
     - Formal proof, and the word accounts of the tree checks in every tree
       test
   * - R11 walk cost
     - ``cmd_latency`` checks the single-node case and ``walk_latency``
       covering routes on a random table against the update target
   * - R12 lane 1 wanted by a sibling probe and by a second path
     - ``delete_sibling``, with ``tree_two_leaf`` and ``tree_shared_parent``
       unchanged
   * - R13 sibling or parent uncorrectable in the replica of lane 1
     - ``ecc_sibling_replica``, and ``ecc_delete_merge`` and
       ``ecc_delete_borrow`` for the sibling of a middle child

.. list-table:: Cases concerning ports
   :header-rows: 1

   * - Case
     - Test or plan
   * - AXI error stops fetching only; fetched commands run to their end;
       completions are kept; ``RESTART`` resumes at ``CMD_CONS``
     - ``axi_read_error`` and ``axi_write_error``, and ``walk_axi_error``
       for a read error while the partition's walk is suspended
   * - Class depths sized for routes spread over many VRFs
     - ``many_vrfs`` and ``tree_many_vrfs``
   * - A low-weight partition alone is not throttled while the engine is
       idle
     - ``weight_idle``
   * - Reservation writes refused when unused reservations plus the reserve
       would exceed the free words
     - ``acct_reservation``, and ``walk_isolation`` for a reservation
       raised while the pool is in use

Seeds and simulators
--------------------

Every test runs in both simulators with assertions on. The random test runs
on fixed seeds, and every flop starts from a random value set by the
simulator's options.

Errors, counters, scrubbing and accounts
----------------------------------------

These tests live in ``dv/tests/hem_top_ecc_tests.svh`` and run in the same
testbench. Two unit testbenches sit beside them.

Fault injection
~~~~~~~~~~~~~~~

Bit flips are planted from the testbench, never through a switch in the
design. A flip is armed for one RAM wrapper (a level memory of one stage and
family, the root table or the default table) in one lane, or in both lanes
at once. At the falling edge before the engine writes the targeted word,
the wrapper's ``wdata_i`` is forced to the written word with one or two
bits flipped, and released after that edge. Only that lane's replica stores
the flips, and the engine's copy of the node is unchanged.

- The word layout is taken from the package: data bits first, then the
  check bits of each 128-bit granule. The data width is found from the
  wrapper's port width, and a word that fits no layout fails the test.
- Two flips always fall in one granule, anywhere among its data and check
  bits, so the word is uncorrectable. Bit positions are random per seed.
- The words a lookup reads are found from the testbench copies of the root
  table and the level memories, by walking the written nodes from the root
  with the package's rank function.

The reference model knows no error, cap or reservation. A lookup that
reads a word with two flips in its lane expects the error answer instead of
the model's. A command whose status the test predicts (cap exceeded, no
space, ECC error) is listed by cookie, and its completion is taken off the
host memory's event queue before the common monitor sees it, with the same
index, phase and order checks.

Codec unit testbench
~~~~~~~~~~~~~~~~~~~~

``dv/unit/secded`` drives ``hem_secded_enc`` and ``hem_secded_dec`` at
data widths 8, 21, 26, 64, 90, 125 and 128, with data of all zeros, all
ones and four random values per width and seed.

- The check width equals ``r + 1`` for the smallest ``r`` with
  ``2^r >= data + r + 1``, and the check bits equal those of an extended
  Hamming code written in the testbench (data at the code positions that
  are not powers of two, even overall parity on top).
- No flip gives ``ECC_CLEAN`` with syndrome 0. Every single flip among data
  and check bits gives ``ECC_CORRECTED``, the original data and a nonzero
  syndrome of its own. Every pair of flips gives ``ECC_UNCORRECTABLE``.
- The check bits are linear in the data.

Scrubber unit testbench
~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/scrub`` runs ``hem_scrub`` against a model of the sequencer, both
replicas of every scrubbed word and the taps. The model applies every
wave's operation at its memory's offset and shows reads on the taps one
cycle later with the replica's SECDED outcome, and pulses
``scrub_done_i`` when a scrubber wave leaves the last stage. Slot 0 goes to
the engine model when it offers a wave, except in one frame of four and
when the scrubber offers a write-back, which restarts the count of four.
The default geometry has eight stages and 92 words, so three waves are in
flight. ``+define+TB_CFG_PROOF`` runs the proof size, and
``+define+TB_CFG_REDUCED`` (test ``scrub_reduced``) runs only the clean
passes at the reduced size and prints the pass time.

.. list-table:: Scrubber unit checks
   :header-rows: 1

   * - Phase
     - Stimulus
     - Checks
   * - Clean
     - two passes with nothing planted
     - no count, no write-back, ``SCRUB_PASS_FRAMES`` within a frame of
       the frames seen and at most one frame per word plus two per memory
   * - Errors, engine idle
     - 14 words with every combination of clean, corrected and
       uncorrectable copies, planted while the scrubber is stopped at the
       start of a pass
     - counts per copy, lost words and their pulses, ``SCRUB_LOG`` of the
       first lost word and its ``MORE`` bit, every word with a good copy
       repaired, no lost word written, lost words counted again next pass
   * - ``ENABLE`` cleared
     - ``enable_i`` cleared right after the read of a word with one
       corrected copy was taken
     - the write-back is still made, at most the one read already offered
       is taken while stopped, and the counts hold after the next pass
   * - Errors, engine busy
     - the same with engine writes and reads of clean words in 70% of the
       slots
     - as above, engine taps ignored
   * - Write-back race
     - the engine writes a word in the first slot after the scrubber read it
     - the write-back is dropped and counted when the engine's write was
       taken first, and a write-back never carries stale contents
   * - Engine saturated
     - the engine offers a wave in every slot 0
     - errors still repaired on the guaranteed frames, a pass of at least
       four frames per word
   * - Clear
     - ``clear_i`` pulse
     - counts, passes and log read 0, a clean pass counts nothing

Every pass must read every word at least once, a scrubber wave carries one
operation and no probe, an offer stays on the port unchanged until it is
taken, and no more than three waves are in flight.

Host unit testbench
~~~~~~~~~~~~~~~~~~~

``dv/unit/host`` runs the register file, the ring engine and the command
queues against a model of software, of the scheduler and of host memory.
The memory answers every burst after a random latency. Read beats of
different IDs interleave beat by beat in random order, write responses of
different IDs return in random order, and each ID keeps its own order.
Error responses are planted per 16-byte word, and a write burst in error
still stores its other beats. Every read must take whole commands on its
partition's ID, no more than the queue holds, within its ring and one 4 KB
page, and every write must lie in its ring on its partition's ID.

.. list-table:: Ring engine checks at memory latency
   :header-rows: 1

   * - Phase
     - Stimulus
     - Checks
   * - Burst read errors
     - six commands read in one burst, or in two across the ring's end, with
       an error on either beat of the first, a middle or the last command,
       round trips of 60 to 200 cycles, another partition running
     - commands ahead of the bad one queued once and in ring order, none
       after it, ``CMD_CONS`` at it, ``STOPPED``, ``ERROR_RESP`` and the
       interrupt set, the other partition done; after RESTART every
       command popped once in order and the queue fills to its depth
   * - Lone partition
     - round trip of 200 cycles for reads and writes, a scheduler model
       running one command at a time for 45 and then 100 cycles
     - the queue never runs dry once the first command has arrived
   * - Write errors
     - an error on one completion of a burst
     - ``CPL_PROD`` at the first completion of the failed burst, the failed
       completion written once before RESTART and once after, a rewritten
       slot holds what it held

Top-level tests
~~~~~~~~~~~~~~~

.. list-table:: Errors on the lookup path and in commands
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``ecc_lookup_single``
     - one flip in the leaf, the root entry or the default entry of a fresh
       VRF, in each family and each lane (12 cases)
     - every swept lookup gives the model's answer on both lanes,
       ``ECC_CORRECTED`` equals the lookups of the VRF and family on the
       flipped lane, nothing logged, ``IRQ_STATUS.ECC`` clear
   * - ``ecc_lookup_double``
     - two flips in the same 12 places
     - lookups of the VRF and family answer error on the flipped lane only,
       and the other lane answers the model's; ``ECC_UNCORRECTABLE`` equals
       those lookups; the log holds the source, word, replica and granule
       with a double-bit syndrome, and ``OVERFLOW`` when more than one
       lookup met the word; ``IRQ_STATUS.ECC`` set
   * - ``ecc_lookup_stages``
     - VRFs grown by random inserts until their root sits at stage 5
       (IPv4) or 4 (IPv6), then one or two flips in a word that a split
       writes at each stage from the root down to the leaves
     - error exactly on the lookups whose search reads that word, on that
       lane; single flips corrected
   * - ``ecc_command``
     - a leaf and a root entry with two flips in both replicas, commands on
       them in both families; the faulted flag cleared by software
     - lookups answer error on both lanes, ``IRQ_STATUS.ECC`` and
       ``irq_o``; the command that meets the word completes with ECC error
       (7), changes nothing and marks the VRF faulted (``FAULT_STATUS``,
       ``FAULT_LAST``, ``IRQ_STATUS.FAULT``); later commands for the VRF
       are refused in both families until the clear, after which the other
       family takes an insert

A command that meets an uncorrectable word after its first write (status
8, design review R5) is covered by ``tree_ecc_partial``.

Every word that the update engine or the range rewriter reads is checked.
A word bad in one replica is read from the other, and a word bad in both
stops the command, as in the specification's section on faulted VRFs. The
tests below plant the error where only a maintenance read of the command
meets it. Each case has a VRF of its own and runs its command alone, with
both lanes looking up all the while: half of the lookups in the command's
range and the leaves or routes around it, half on random keys of the VRF.
Outside the command, a lookup whose search reads the bad word must answer
error on each lane whose replica holds it and the model's answer on the
other lane. While the command runs it may give either, and once the word
is written again in a replica that lane answers from the model. After a
command that stops, the log must name the word (source and word), the VRF
must be faulted with ``FAULT_LAST`` and ``IRQ_STATUS.FAULT``, and
``ECC_UNCORRECTABLE`` must exceed the lookups that answered error since the
log was cleared, since the command's own read is counted too. After a
success nothing is faulted.

.. list-table:: ECC on maintenance reads
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``ecc_delete_borrow``
     - per family, a two-level tree grown in address order; a two-address
       route added to the second leaf, which is trimmed to one over its
       minimum; its left sibling set two over the minimum and written once
       more with two flips in lane 0's replica, lane 1's, or both; then the
       delete of the route, in one pass with no walk, which leaves the leaf
       under its minimum so that it borrows from the sibling
     - success and the same number of leaves with one replica bad; ECC
       error (7), the tree unchanged and the fault, log and count checks
       with both bad; values of every entry and a sweep after each case
   * - ``ecc_delete_merge``
     - the same with the sibling at its minimum, so that the leaf merges
       with it
     - success and one leaf fewer with one replica bad; ECC error and the
       fault checks with both
   * - ``ecc_replace_default``
     - per family, a VRF with one route and a default route whose entry is
       written with two flips in lane 0's replica, lane 1's, or both; a
       replace of the default route, which reads the entry to find the
       route
     - with one replica bad, success, the entry written again in both
       replicas and every lookup answered from the model after it; with
       both bad, ECC error, lookups of the VRF and family answering error
       on both lanes throughout, source 18 and the table address in the log
   * - ``ecc_replace_ovf``
     - an IPv6 VRF with a /64, a /96 overflow route inside it and a default
       entry bad in one replica or both, then a replace of the /96
     - success in every case, since the overflow table has no check bits
       and the replace reads no other word; lookups in the /64 and the /96
       answer error on the damaged lanes throughout and the new or old next
       hop on a clean lane; nothing faulted
   * - ``ecc_insert_one_replica``
     - per family and lane, a root leaf with two flips in that lane's
       replica, then an insert into the leaf
     - success, nothing faulted, the leaf written again, and lookups
       through it answering error on the damaged lane until then

.. list-table:: Lookup counters
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``counters``
     - both lanes at full rate with lookups that hit, fall to a default and
       miss, first all on one VRF, then VRFs in turn with the lanes out of
       step, then both lanes on the same VRF in a cycle, then random;
       snapshots and clears every 1 to 120 cycles during traffic; snapshots
       of VRFs 256 and 4095 (design review R1)
     - every snapshot equals the count of responses that left either lane
       before its snapshot cycle, found from the write response (4 cycles
       before ``s_axil_bvalid``) and checked to fall 2 to 11 cycles after
       the later write channel was accepted, with no response in that
       cycle; a clear restarts the model's count at the same cycle; exact
       counts of every VRF after traffic stops
   * - ``counters_init``
     - reset in the middle of counted traffic, a snapshot write in the
       first cycle after reset, snapshots during init, one snapshot write
       accepted in the first ready cycle after init, requests queued
       through init
     - zero counts through init, the first accept in the first ready
       cycle, exact counts after it
   * - ``counters_error``
     - a root entry with two flips in lane 0, traffic on it and a clean VRF
       in the counter patterns
     - error counts exact, with hits and misses of the other VRF

.. list-table:: Partition accounts
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``acct_cap``
     - a cap of three IPv4 leaf words on partition 1, six new VRFs on it
       while partition 2 fills twelve
     - the fourth to sixth inserts complete with cap exceeded and write
       nothing, ``ACCT_USED`` of both partitions, an insert into a leaf with
       room is free, a VRF emptied returns its word after deferred free
       drains
   * - ``acct_split``
     - a VRF filled to one insert below a leaf split, the cap of the stage-6
       class (then of the leaves) set to the words in use
     - the splitting insert completes with cap exceeded and changes
       nothing, and succeeds after the cap is raised
   * - ``acct_reservation``
     - reservation writes at the edge of the free words; a pool of 24
       unreserved leaf words flooded by partition 2 at ten times the weight
       of partition 1, which allocates its 16 reserved words
     - refusals set ``ACCT_STATUS`` bit 0 and ``IRQ_STATUS.RESV_REFUSED``
       and keep the old value; partition 2 gets exactly the pool and then
       no space; partition 1 gets its whole reservation
   * - ``acct_refused``
     - a reservation of 8 IPv4 leaf words, then caps of 4, 7 and 8, and cap
       and reservation writes naming partition 4, partition 15, class 17 and
       class 31
     - the caps below the reservation and every write outside the
       configuration refused, keeping the old value; the partition's insert
       and delete then charge and return one leaf word
   * - ``ovf_cap``
     - a cap of two overflow entries on partition 1, four IPv6 /128
       inserts, then the cap raised by one
     - the third and fourth complete with cap exceeded while the table has
       free entries, ``ACCT_USED`` of the overflow class, and the insert
       succeeds after the cap is raised
   * - ``random_accounts``
     - random commands on all four partitions with both lanes at full
       rate, while weights, ``MAX_WEIGHT`` and reservations are rewritten
     - every write taken and read back, every answer against the model,
       and at the end every tree, the words of every class and each
       partition's ``ACCT_USED`` against the words its trees hold


.. list-table:: Scrubbing
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``scrub``
     - the root of a two-level IPv4 tree (stage 6, early in the walk) with
       one flip in one copy, two flips in one copy and two flips in both
       copies, one VRF each, ``SCRUB_PERIOD`` 1, lookups on the VRF while
       the scrubber runs
     - the counts step by exactly one corrected copy, one uncorrectable
       copy, and two uncorrectable copies with one lost word; lookups on the
       flipped lane may answer error only until the repair and read clean
       after it; ``SCRUB_LOG`` names the lost word and
       ``IRQ_STATUS.SCRUB`` is set
   * - ``scrub_tables``
     - a root entry with two flips in lane 0's copy and a default entry
       with one flip in lane 1's copy, scrubbed at the end of a pass with
       lookups off while the pass runs
     - the counts step by exactly one corrected and one uncorrectable copy,
       and both entries read clean on both lanes afterwards
   * - ``scrub_dropped``
     - ``SCRUB_PERIOD`` 0, five leaves with one flip each, and the doorbell
       of a command that writes each leaf rung when the scrubber reads the
       word a measured number of places ahead of it; the engine's writes
       carry new flips of their own (one or two in lane 1's copy, or two in
       both copies)
     - at least one write-back is dropped, and ``SCRUB_DROPPED`` equals the
       write-backs owed less those seen at the write ports of both
       replicas; no old word is written back after the engine's write; the
       next pass finds every new flip with exact count steps and writes the
       engine's word back to both replicas, or logs the word bad in both
       copies with ``IRQ_STATUS.SCRUB``; the repaired leaves then read clean
       on both lanes and the lost one answers error
   * - ``scrub_grant``
     - ``SCRUB_PERIOD`` written 1 and then 0, with the scrubber on and
       partitions 1 and 2 at weight 1 each timing one command at a time for
       up to 600,000 cycles at each
     - ``SCRUB_PERIOD`` reads 2 after the write of 1 and 0 after the write
       of 0 (design review R15); every command completes within the grant
       bound for its period, computed with the scrubber's reads and
       write-backs in one function of the test; scrubber passes, corrected
       copies and dropped write-backs printed
   * - ``scrub_grant_writeback``
     - ``SCRUB_PERIOD`` written 1 and then 0, each after a reset; single
       flips planted in lane 0's copy, lane 1's or both of the root leaves
       of as many IPv4 VRFs as one longest step can lose write-backs to
       the scrubber (C + 3 at the shortest period, C + 1 at 0, with C =
       124 at B = 16), taken in a row of the leaf memory; the scrubber
       walks the upper levels with the engine idle, and partition 1 floods
       while partitions 2 and 3 send one command at a time before it
       reaches the planted words
     - no copy corrected before the streams start; every command of the
       three partitions completes, from the later of its read data and
       its partition's last completion, within the grant bound of the
       period with the write-backs counted (``C_N`` of the specification,
       Q = 2, weights 1), plus 300 host cycles; ``SCRUB_CORRECTED`` equals
       the flipped copies, nothing uncorrectable, lost or dropped, empty
       ``SCRUB_LOG`` and ECC log, no ECC or scrub interrupt; lookups
       correct at least one word per planted word before the scrub and
       none after it; every lookup answer checked (design review R15)
   * - ``ecc_sibling_partial``
     - a delete whose walk has written and whose borrow or merge then
       reads a left sibling with two flips in both copies, IPv4 and IPv6
     - the partly-applied status, the faulted VRF, the interrupt and the
       log entry of the sibling; ``ECC_UNCORRECTABLE`` steps by exactly the
       lookup errors plus 2; later commands of the VRF complete with the ECC
       error; lookups that read the sibling answer error on both lanes; a
       lookup that left before the delete's first write sees the table
       before it, one accepted after the completion is written sees the
       table after it, and one in between sees either, with both classes
       seen in every case

Not covered yet
~~~~~~~~~~~~~~~

- Errors in the level memories of stages 0 to 3 (IPv6) and 2 to 4 (IPv4)
  at the top level, which need trees of more than about 500 routes per VRF.
  The lane and level stage unit testbenches plant flips in every stage.

Coverage
--------

``make test COVERAGE=1`` builds every Verilator model with line, branch and
covergroup points, and each Verilator run writes its own data file.
``make coverage`` merges the data of such a run and reports the lines and
branches of every RTL file, each counted once over all its instances. The
target is 90% of the lines and 90% of the branches of every file.

- Code between ```ifndef SYNTHESIS`` and its ```endif`` (assertions, their
  check functions and the testbench views of the memories) is not part of
  the design. It is counted apart and left out of the percentages.
- A point that no test can reach is listed in
  ``scripts/coverage/exclusions.tsv`` with its line range, a text that the
  first line must hold, and the reason. An entry whose text has moved, or
  whose points are all covered, fails the report.
- Verilator places no counter in a branch arm that ends in ``return``
  inside a function, so such a point reads 0 however often it runs. It is
  excluded as not countable, with the function named in its reason.
- Every uncovered point that is not excluded is written to
  ``uncovered.txt`` beside the report.
- A Verilator run of ``dv/tests.list`` without data fails the report,
  except for a failing run that ``dv/known_issues.list`` excuses. Its
  ``$fatal`` ends the model before the data is written, so the report
  names the run among its notes and its lines count for nothing.

The functional bins are sampled at the ports of the update units and the
ECC log. The testbench also counts them itself and prints the counts at
the end of every run, so the simulator's runs add to them as well.

.. list-table:: Functional bins
   :header-rows: 1

   * - Group
     - Bins
   * - ``cg_outcome``
     - opcode by family by tree outcome: single pass, leaf split, split
       cascade, root split, tree full, borrow left and right, merge, root
       shrink, internal delete, two passes, walk, suspended and resumed walk
   * - ``cg_status``
     - every completion status
   * - ``cg_ecc``
     - memory kind (level, root, default, overflow) by replica by corrected
       or uncorrectable
   * - ``cg_scrub``
     - repairs of a node, root or default word, uncorrectable and lost
       words, dropped write-backs
   * - ``cg_sched``
     - fast-forward, chunk ended by the bound or by a waiting partition,
       completion ring full
   * - ``cg_refusal``
     - cap exceeded, no space, refused reservation and cap writes
   * - ``cg_map``
     - map writes taken, and refused for routes, a queued, suspended or
       running command, or a VRF or partition out of range

A bin that no test of ``make test`` can hit is listed in
``scripts/coverage/waived_bins.tsv`` with its reason, and a waived bin that
is hit fails the report.

These top-level tests were written to reach points that no other test
reached.

.. list-table:: Tests written for coverage
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``cpl_restart``
     - the first completion write of a batch answered SLVERR, with a batch
       of one, with the completion index two places before the end of a
       ring of 16, and two places before the 4 KB boundary of a ring of
       512, then RESTART
     - the partition stopped with ``CPL_PROD`` held and no completion
       stored; after the restart the first burst starts at the failed index
       and holds the batch, or stops at the ring end or the boundary, and
       ``CPL_PROD`` ends past the batch
   * - ``cpl_reenable``
     - write responses delayed 400 cycles, and the ring set up again
       between a completion's write and its response
     - ``CPL_PROD`` of the new ring stays 0 after the old response, and
       the next completion is written at index 0 with phase 1
   * - ``fetch_page``
     - a command ring of 256 entries, 125 commands run, then eight rung
       with the queue empty
     - no read crosses a 4 KB boundary, one read takes the three commands
       from 125, and ``CMD_CONS`` reaches 133
   * - ``ecc_split_copies``
     - the root of a two-level IPv4 tree with two flips in copy 0 and its
       first leaf with two flips in copy 1, then an insert into that leaf
     - lookups answer error on both lanes, the insert completes with ECC
       error before any write, and the VRF is faulted with
       ``IRQ_STATUS.FAULT``
   * - ``insert_held_partial``
     - a two-leaf insert over a separator of the root with both leaves
       full, and the root's rewrite by its boundary pass given two flips in
       both copies
     - the insert completes as partly applied, the VRF is faulted with the
       interrupt, and every lookup of the family answers error on both
       lanes

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``formal/`` at the proof size
(``HEM_CFG_PROOF``: 8-bit keys, fan-out 3, two levels, four VRFs, a frame of
ten cycles). Every property is written once, as a clocked ``assert
property`` of one expression in a checker module (``hem_*_check.sv``). The
proof harness (``tb_formal_*.sv``) places the checker next to the unit and
constrains the inputs to what the neighbouring units can present. For
simulation the same checker is bound into the unit, or the harness itself is
driven by a random testbench, and the line of ``dv/tests.list`` named in the
table runs it in both simulators.

Each run stops after 300 s, or after the longer limit that
``formal/formal.mk`` gives it, and each of its processes is held to 4 GB of
virtual memory. A run that fails, is undecided or is cut off fails the
target, so ``make formal`` passes only when every run has passed.

A proof by k-induction passes its base case from reset to the depth given
and then its induction step at that depth, so it holds at every depth.
Where the properties alone are not inductive, the harness or the checker
asserts extra invariants on the unit's state. They are proved with the
properties and are never assumed.

.. list-table:: Proofs
   :header-rows: 1

   * - Run
     - Property
     - Engine and depth
     - Simulation
   * - ``vrf_map-refusal``
     - A map write is taken only when its VRF and partition are within the
       configuration, the VRF holds no route and no tree word, and no
       command of it is queued, suspended or running. A route count change
       waits at most 23 cycles in the map's delta queue, and the VRF is
       refused while one waits, so such a write is taken once no change of
       its VRF has been handed over for 24 cycles.
     - smtbmc bitwuzla, k-induction, depth 12
     - ``vrf_map_check``
   * - ``lane-order``
     - Every accepted request of a lane is answered exactly once,
       ``lookup_latency`` cycles after its accept, with its own tag, so
       answers keep request order. Ready is low only in the reserved slot
       and before init is done.
     - smtbmc yices, k-induction, depth 16 (the lane latency is 12)
     - ``lane_check``
   * - ``defer-return``
     - A word handed to deferred free returns to its free list only after
       every lookup accepted in or before the cycle of its handover has
       left its lane (answer cycle included), with a lookup possible in
       every cycle.
     - smtbmc bitwuzla, k-induction, depth 3
     - ``defer_check``
   * - ``alloc-induct``
     - Every word of a class is in exactly one of its free list, deferred
       free and the tree. A pop gives out only a free word, a release
       returns only a deferred word, and the list lengths and the deferred
       queue hold exactly the words the checker places there, so no word is
       given out twice and none is lost. The free list stays above the
       admitted words plus the maintenance reserve, less the reserve words
       lent to shadow words. The usage of every partition and class equals
       the words the partition holds.
     - smtbmc bitwuzla, k-induction, depth 2
     - ``alloc_check``
   * - ``sched-bound``, ``sched-bound_w4f4``
     - A partition that waits with a queued or suspended command is granted
       before the other partitions have had more than ``ceil(C * M / w) +
       1`` rounds of grants, with ``C`` the longest step seen in frames,
       ``M`` the largest weight and ``w`` the partition's weight. The
       scheduler's grant and completion rules hold too.
     - smtbmc yices, k-induction, depth 20
     - ``sched_check``
   * - ``sched-gap``
     - While a partition is eligible and the weights are unchanged, the
       engine is never left without a step or a grant offer for more than
       one frame.
     - smtbmc yices, k-induction, depth 20
     - ``sched_check``
   * - ``wave-induct``
     - With a lookup offered on both lanes in every cycle, a tracked lookup
       reads the root table, both node levels of its family and the default
       table each before or after the write of a tracked wave at that
       level, on the same side at every level, never in the cycle of a
       write, and only within its latency. The tracked wave is any wave the
       sequencer takes, from the engine or the scrubber.
     - smtbmc yices, k-induction, depth 28
     - ``wave_check``

Each proof but the scheduler's has a cover run (``-cover``) that shows its
cases are reached: a map write taken and one refused, back-to-back answers
of a lane, a deferred word released, a freed word back on its free list,
and a wave met on each level from either side.

Lane order
~~~~~~~~~~

The lane runs alone with the real frame counter and free requests, probes,
maintenance operations and memory contents. Init done rises once and stays
high. Depth 16 covers the 12 cycles of the lane latency plus the slot of
the accept, so the induction step sees every request in flight.

Deferred free
~~~~~~~~~~~~~

The queue of the allocator runs alone with a tracked word chosen by the
solver. A lookup can be accepted in every cycle, handovers respect the
queue's ready and the release is taken when offered. The rule covers the
engine's handover: a word is handed over no earlier than the cycle in
which the write wave that unlinks it is taken, and no lookup is accepted
in that cycle, so every lookup that can still read the word was accepted
before the handover. The harness asserts
where the tracked word sits (queue memory, read, head or release stage),
its stamp and its age, which makes the return rule inductive at depth 3.
That the free list then gives out only returned words is part of the
allocator proof.

Allocator ownership
~~~~~~~~~~~~~~~~~~~

The allocator runs with words in two classes only, the first IPv6 class (6
words, with a maintenance reserve of 2) and the overflow class (4 words,
without one), and a frame of four cycles. Every class has its own copy of
the list logic, so the others add state and no new behaviour. The account
registers keep their reset values, which admit every partition to the whole
class.

We assume what the tree engine presents:

- One admission at a time, after init. An admission of another partition
  comes only once the words admitted before have been popped or given back.
- A pop only of a word admitted and not yet popped, outside an admission.
- A free only of a word in the tree, naming the partition that holds it.

The checker keeps the owner and the partition of every word. The harness
asserts that the words listed on each free list, in a pop on its way out
and in every place of the deferred queue are in range, owned as listed and
all different, that the lent reserve words stay within the reserve, and
that the checker's view of the admission in progress matches the
allocator's. Three more groups of invariants close the induction:

- The check registers of an admission. From the snapshot to the answer no
  word is popped, freed or given back, and a word returning from deferred
  free either adds to the free list or repays a borrowed reserve word. The
  registered room is therefore a lower bound of the slack above the floor
  that the admitted words will leave, and a verdict that passes a class
  implies that this slack is not negative.
- The account tables. The harness writes no account register, so every
  reservation and the sums of unused reservations stay zero.
- Init and the queue head. While the lists fill, word ``i`` of a list
  holds pointer ``i``, and nothing is admitted, promised, lent or charged.
  A read of the deferred queue is in flight only while its head is empty.

The checker's properties are sampled at the clock, so the harness also
asserts them in the same cycle, which lets the induction step use them.
With these the proof closes by k-induction at depth 2 with bitwuzla
in about 80 s (``make formal-alloc-induct``). With yices the step was not decided
within 15 minutes at depth 1 or within 20 minutes at depth 2.

Scheduler grant bound
~~~~~~~~~~~~~~~~~~~~~

The scheduler runs with two partitions, free commands, a completion ring of
two places per partition drained by the host at will, and an engine that
takes a grant within one cycle and returns the step within two. Weights and
the largest weight are fixed after reset. The checker asserts invariants
that tie the deficits, credits and round of a waiting partition to the
grants seen, so every run is inductive at depth 20. The induction step of
the bound closes after 10 cycles.

``sched-bound`` and ``sched-gap`` take weights and step lengths of 1 to 2,
and ``sched-bound_w4f4`` takes weights and step lengths of 1 to 4. The
counters of a waiting partition are sized from the largest weight and step,
so the tasks ``bound_full`` and ``gap_full`` of ``formal/sched.sby`` take
the whole range of the registers (weights of 1 to 255, steps of 1 to 255
frames). They are not decided within the time limit and are not part of
``make formal`` (see the known issues). Runs with bitwuzla, which closed
the allocator proof, did no better. For the bound, the base case passed 12
of its 20 steps in 30 minutes and the induction stayed at a step of 10
cycles. The engine's frame count saturates
at 255, so a longer step is charged as 255 frames.

What remains unproved is the bound at weights or steps above 4, with more
than two partitions, and the round length in cycles (the weight term plus
``C`` frames per round). The top-level tests ``walk_grant``,
``walk_weights`` and ``isolation`` check grants against the bound at
weights of 1 to 255.

Wave atomicity
~~~~~~~~~~~~~~

The sequencer and both lanes run under full lookup traffic, with the
frame counter and the sequencer's init. The node memories are replaced by a
stand-in (``formal/hem_level_mem_free.sv``) that returns a free word and
outcome on every read, because their contents steer where a later lookup
reads, never whether or when. The root and default tables are real. The
harness assumes:

- Both lanes are offered a request in every cycle.
- The engine and the scrubber hold a wave until it is taken, and every
  operation of a wave names a distinct memory that exists. The engine's
  hint of an offer in the next cycle is left free, so the proof holds for
  any hint.
- The tracked lookup of a lane is the one request with the tracked family
  and tree key, and the only one with the tracked tag.

At the proof size a wave lasts nine cycles, so it ends before the next
frame's wave starts, and every write seen while the tracked wave is live is
its own. The proof tracks the lookup of lane 0, because the lanes are
copies fed by the same maintenance ports, and the simulation twin tracks
both. The harness asserts only that the frame counter stays within its
frame and that the checker holds a lookup only once the lane has taken it.
A stale record or a half-taken wave leaves the lanes and the checker
within the 12 cycles of a lookup and the 9 of a wave, so the induction
closes after 18 steps, and the depth of 28 leaves room for the frame
between a lookup and a wave.

The simulation twin drives the harness with random legal waves and
lookups, and the tracked lookups of both lanes straddle one engine wave
that writes the root table, a node level and the default table.

End-to-end answers
~~~~~~~~~~~~~~~~~~

The harness ``formal/tb_formal_e2e.sv`` holds the sequencer, both lanes
with their real memories, the allocator, the tree engine and the range
walk at the proof size, with the scrubber left out. Commands enter at the
engine's grant port. Once init is done the harness grants an insert of one
route and, after its completion, the delete of a second route, which may
be the first one or any other. The solver picks each route's family, VRF,
length (0 up to the family's tree key width), prefix and next hop, and
they stay fixed from reset. Routes stay in the tree and the default
table, so the overflow table never holds an entry and its answer is no
match. The VRF map is replaced by its reset answer (every VRF in
partition 0), given in the cycle after a query.

Both lanes look up a free key, family and VRF whenever the solver asks. A
brute-force model keeps the route set after each command and answers any
key by linear longest match. Every answer must equal the model's answer of
a table from the lookup's accept (counting a completion posted in that
cycle) up to the commands started by its exit. Each command must complete
with the model's status (success, or not found for the delete of an absent
route), and both must complete by cycle 112.

The harness and its simulation twin are built with ``HEM_PROOF_WIDTHS``
defined, which gives the package the format widths of the proof size
alone: 16-bit request keys, 8-bit tree addresses, 4-bit codes and node
pointers, two stages, nodes of two entries and three children, 2-bit next
hops and VRFs, and 3-bit frame counts. A node record shrinks from 2,151
bits to 62 and a wave from 7,619 bits to 404. In both builds the walk ends
a chunk after seven frames, the most that a 3-bit count holds, and the
twin gives the same answers, hits and completion cycles at either width
(seed 1).

In simulation (``e2e_check``, 40 random route pairs per seed, seeds 1 to 3
in both simulators) both commands complete by cycle 83. In a typical run
init ends in cycle 13, the insert's probe rides the bubble of cycle 20 and
its write wave is taken in cycle 50, which completes it. The delete's probe
follows in cycle 60 and its write wave in cycle 80, and it completes in
cycle 82. A lookup answers 12 cycles after its accept, so answers that can
see the inserted route start in cycle 63 and answers after the delete in
cycle 93. A depth of 120 checks every answer of a lookup accepted up to
cycle 107 and the completion bound of cycle 112.

Starting from an empty table, the insert puts at most two entries into a
new root leaf and the delete removes them again, so the two commands
cover every family, VRF, length and prefix of a route, the default route,
a route that ends at the all-ones address and the delete of an absent
route, but no split, merge or borrow.

The bit-level model has 11,740 latches and 150,000 AND gates (73,082 and
1.1 million at the full-size widths) and is built in two minutes. The
bounded run (``make formal-e2e-bmc``, abc bmc3 on one core) passes the
first 64 steps in 50 s. From step 65 on, where answers first read the
words the insert wrote, each step takes one to eight minutes. The run
found no failure up to depth 100 in 6,700 s of solving on the shared
machine, at 1.5 GB, before it was stopped (see the README, Formal proofs).
At that rate its last 20 steps need about two hours more, past its limit
of 2.5 hours, so it is not part of ``make formal`` and is listed as a
known issue.
