Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan and the
requirements added cases S1 to S4. The table keeps each case that held for
the plan, the fix and what covers it. Every test named is in the test plan
and runs under ``make test`` unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Per-VRF counters in one single-port RAM per lane need 19 accesses in
       a ten-cycle frame, and back-to-back lookups of one VRF read a stale
       count.
     - serious
     - One-read one-write counter array with a same-VRF bypass. Host reads
       use the read port in the bubble.
     - Top-level ``counters``: both lanes at full rate on one VRF, then on
       VRFs in turn and on one VRF in the same cycle, with every snapshot
       and clear during traffic checked exactly. ``counters_init`` and
       ``counters_error`` cover the first cycles after init and the error
       count.
   * - R2
     - A walk chunk limited only by write frames lets one covering insert
       probe thousands of leaves while every other partition waits.
     - serious
     - A chunk is bounded by every frame the step holds the engine.
     - Top-level ``walk_grant``: 255.0.0.0/8 over its two /9 halves and
       2,000 /24s, at B = 16 and 4, while a second partition's commands are
       timed against the grant bound. The case sits at the top of the
       address space, where the insert and the delete both walk.
       ``walk_chunk`` times two partitions the same way at B from 1 to 255.
       A chunk also ends after its first node while another partition is
       eligible (range rewriter unit test).
   * - R3
     - A partition whose host stops draining completions blocks the engine,
       drops a completion or needs an unbounded buffer.
     - serious
     - A partition is eligible only while its completion ring has a place
       for every command it has started. The place is taken at the first
       grant.
     - Scheduler unit test (full completion ring) and top-level
       ``cpl_full``: partition 1's completion ring left full while
       partition 2 runs ten commands, then drained, with every command of
       partition 1 completed once and in order.
   * - R4
     - A VRF moved to another partition while a walk is suspended lets the
       resumed walk write stale next hops, and node accounts move.
     - serious
     - A map write is refused and flagged unless the VRF is empty and no
       command for it is queued, suspended or running.
     - VRF map unit test, top-level ``map`` (writes to a VRF with a route
       and to one with a queued command refused and flagged, to an empty
       idle VRF taken), and an unbounded proof of the refusal rule at the
       proof size (``make formal``).
   * - R5
     - An uncorrectable error found after a delete's walk has written is
       reported as nothing written.
     - serious
     - Status partly applied, the VRF marked faulted, interrupt raised.
       Before the first write the status is ECC error.
     - Top-level ``ecc_command`` covers ECC error before the first write.
       ``tree_ecc_partial`` plants two flipped bits in both replicas of a
       leaf in the middle of a covering route's range, per family. A delete
       searched into that leaf must end with ECC error and nothing written.
       A delete and an insert of the covering route, whose range walk meets
       the leaf after the first write, must end partly applied. Each case
       checks the faulted flag, ``FAULT_LAST``, the interrupt and the
       lookups (error through the leaf, the answer from before or after the
       command elsewhere). ``ecc_delete_borrow``, ``ecc_delete_merge`` and
       ``ecc_replace_default`` plant the error in a word that only a
       maintenance read of the command meets (the sibling of a repaired
       leaf, the default entry), in both replicas for ECC error with
       nothing written and in one replica for success. These three fail
       until sibling and default table reads are checked (known issues).
   * - R6
     - At the proof size an insert whose boundary and start entry each split
       a leaf is admitted from separate paths, then needs a root split after
       the boundary is written.
     - serious
     - Admission applies both insertions in order to the captured paths and
       decides tree full before any write.
     - Update-engine unit test at the proof size. At the top level
       ``tree_shared_parent`` builds the analogue at the reduced size: two
       full leaves under a parent one entry short of full, once as the root
       of a two-level tree and once as a parent in a three-level tree, and
       an insert that starts at the address of a separator that is a start
       entry, with a shorter length, so that its start entry and boundary
       fall on either side of that separator. The tree checks after the
       command find a stale boundary or a partial split. The command must
       complete whole, with both leaves and the parent split, because the
       root is not in the family's top stage. A refusal as tree full needs
       a root in the top stage, which no top-level test reaches at the
       reduced size. ``tree_two_leaf`` runs the same insert with room in
       the parent. Both pass in the simulator.
   * - R7
     - A quantum of one frame per weight unit gives a flooding partition
       four steps per turn, so a victim waits more than twice its unloaded
       latency.
     - serious
     - A visit runs at most one step while the deficit is positive. A step
       costs its frames times the largest weight.
     - Scheduler unit test (flooding partition). The top-level
       ``isolation`` and ``walk_isolation`` measure the victim median with
       and without a tenfold flood and fail when the loaded median is more
       than twice the unloaded one. ``walk_isolation`` puts walks and
       splits in the flood and fails unless the victim allocates its whole
       reservation during it, and ``acct_reservation`` does the same
       against a flood at ten times the victim's weight. A walk chunk ends
       at its next node while another partition is eligible, so a flood of
       walks holds the victim for about one node at a time.
   * - R8
     - The grant bound ignores a deficit driven far below zero by a step
       dearer than the quantum, and the scrubber's frames.
     - serious
     - The bound counts ``ceil(C / w)`` rounds, the round length and the
       scrubber's frames.
     - Scheduler unit test checks every grant against the bound in rounds.
       The scheduler's grant bound is proved by k-induction within the
       harness's limits of weights up to 2 and steps up to 2 frames
       (``make formal``). The scrubber's frames are not in the proof.
       Top-level ``isolation`` checks every victim command at weights 255
       and 1 against the bound, and ``walk_weights`` checks every command
       of a partition at weight 1 and then 255 while a partition at the
       other end of the range walks in chunks of B frames.
   * - R9
     - Seven IPv6 levels fill at about 19K routes in one VRF loaded in
       address order.
     - serious
     - Eight IPv6 levels. IPv4 memories sit on stages 2 to 7.
     - Lane unit test and top-level tests use eight IPv6 stages.
       ``tree_capacity`` and ``tree_capacity_down`` (``make test-long``)
       fill one VRF per family in ascending and in descending order at the
       reduced size and print the entries at the first refusal against the
       specification's per-VRF figure. At the reduced size the leaf class
       runs out before any tree is full: in ascending order the first
       refusal was no space at 38,475 IPv4 and 37,009 IPv6 routes, with the
       leaf class at its reserve, and in descending order at 43,284 IPv4
       and 55,253 IPv6 routes (simulator, seed 1, on the design before the
       SECDED decoder rewrite). Both tests also print update latency per
       family, for the fill and for the emptying. Neither run has ended:
       each passed its refusals and the delete of the IPv4 table, and then
       the simulator started it anew behind an internal fault of its own
       and the second start was stopped for time. In Verilator neither can
       end within the one-hour limit of its line (known issues). The
       full-size figure is not measured.
   * - R10
     - A shadow word between allocation and link, and the maintenance
       reserve, belong to none of tree, free list and deferred free.
     - minor
     - The reserve is a floor on the free list. A word counts as tree from
       allocation to unlink.
     - Allocator unit test checks free plus deferred plus allocated equals
       the class depth. The allocator proof of ``make formal`` shows by
       k-induction that no word is given out twice or lost and that each
       partition's usage equals the words it holds, at the proof size with
       two classes and the account registers at their reset values. The
       top-level tree tests (``tree_grow_shrink``, ``tree_random``,
       ``tree_two_leaf``, ``tree_shared_parent``, ``tree_internal``) check
       that the words of all trees plus ``CLASS_FREE`` plus
       ``CLASS_DEFERRED`` equal each class depth, and ``tree_grow_shrink``
       and ``tree_random`` that the free lists are back at their init
       counts once every route is deleted. ``delete_random`` deletes every
       route of two VRFs twice, in random order, and checks the free lists
       back at their init counts after each emptying. The other delete
       tests check the word accounts after their splits, borrows and
       merges.
   * - R11
     - A walk costs about three frames per leaf, not two.
     - minor
     - Budget three frames per leaf, or 1.5 with sibling fetch.
     - Top-level ``walk_latency`` checks the median and 99th percentile of
       covering inserts and deletes on a random table against the update
       target, and fails when either is missed.
   * - R12
     - An insert whose start entry and boundary fall in two leaves under one
       full parent needs both paths before admission, but lane 1 carries a
       sibling probe. The second path is lost, or admission works from one
       path and a refusal comes after a write. Walk probes and ECC
       re-probes need lane 1 as well.
     - serious
     - The sibling probe rides lane 1 only on a delete's probe where lane 1
       has no other job. Elsewhere the sibling is read in a wave.
     - Top-level ``delete_sibling``: per family, at two and three levels,
       deletes that borrow from the right sibling, from the left sibling
       and that merge, mixed with inserts over two full leaves under a
       parent one short of full (the root at two levels) and with covering
       inserts and deletes that walk, both lanes at full rate and every
       answer checked. Each of those inserts is first refused whole with
       the partition's cap one leaf word short, and again one parent word
       short, with the tree and the accounts unchanged. ``tree_two_leaf``
       and ``tree_shared_parent`` run unchanged.
   * - R13
     - The sibling is read from the replica of lane 1 only. A sibling with
       a double-bit error there and clean in the other replica ends the
       delete with an ECC error that the two copies do not have, or is
       merged under fresh check bits.
     - serious
     - A sibling or parent word that lane 1 reads as uncorrectable counts as
       a missing sibling and is read again in a wave that returns both
       replicas.
     - Top-level ``ecc_sibling_replica``: per family, a delete that merges
       at the leaf with two flips in one replica of the sibling, and one
       with them in one replica of the parent, for lane 1 and for lane 0.
       The delete completes as success, lookups that read the bad replica
       answer error and every other answer is checked, and the error count
       and log hold the lookups' errors only.
   * - R14
     - Debt kept while idle is never repaid. A victim at weight 1 against a
       flooder at 16 leaves a 5-frame insert 79 in debt, and rounds that
       credit only waiting partitions never repay it, so every later
       command of the victim waits about 16 flooder steps even within its
       share. Clearing the debt instead lets a partition that posts one
       command at a time escape its charge.
     - serious
     - A partition whose queue runs dry loses its positive credit and keeps
       its debt. Every round credits an idle partition in debt with its
       weight, up to zero.
     - Scheduler unit test (one command at a time faster than its share at
       weights 1:16, 1:4 and 8:255), top-level ``debt_weight`` (weight 1
       posting one command at a time against a flooder at 16, held to its
       weight) and ``debt_victim`` (median within twice unloaded).
       Scheduler proofs at the proof size's own widths with debts kept.
   * - R15
     - A scrub period of 0 (idle slots only) would be raised to 2, and at
       N = 2 the scrubber's reads and write-backs can take three frames of
       four from a step of many frames, so the stated bound undercounts.
     - serious
     - Only a write of 1 is stored as 2, and 0 keeps its meaning. The grant
       bound is stated for every legal period with the write-backs counted.
     - Top-level ``scrub_grant`` at the shortest legal period (a write of 1
       reads back 2) and at 0, every command timed against the stated
       bound.
   * - R16
     - A burst of four commands whose third command's beats return an
       error: the fourth command is queued and runs, and after the restart
       it runs again, while the queue room of the dropped commands leaks.
       Interleaved beats of two IDs could also split a command.
     - serious
     - Commands are assembled per AXI ID. The first beat in error ends the
       partition's fetch, later beats and bursts of the partition are
       dropped with their room returned, and the consumer index stays at
       the first command not wholly OKAY.
     - Host unit test and top-level ``axi_read_burst_error``: error
       responses on the first, a middle and the last command of a burst
       and at a ring wrap, at a round trip of 200 +-50 cycles with data of
       other partitions interleaved. No command runs twice or out of order
       after the restart and the other partitions run on.
   * - S1
     - An AXI error during a suspended insert drops it. The host sends it
       again, the engine sees the start entry and treats it as a replace,
       and the boundary keeps a stale next hop.
     - serious
     - An AXI error stops fetching only. Every fetched command runs to its
       end and its completion is kept until it can be written. Restart
       resumes fetching at ``CMD_CONS``.
     - Host unit test, top-level ``axi_read_error`` and
       ``axi_write_error``, and ``walk_axi_error`` for a read error while
       the partition's walk is suspended.
   * - S2
     - Class depths set from minimum fill run out when routes are spread
       over many VRFs, because every VRF has a root that may hold one entry.
     - serious
     - Each level is sized for the worst spread, with one root per VRF and
       the reserve. The depths are listed in the specification.
     - The depths follow from the rule in the interface specification.
       Top-level ``many_vrfs`` puts a route of each family in every VRF, and
       ``tree_many_vrfs`` loads every VRF in address order with 40 routes
       per family, with splits and a root of each VRF above the leaves, and
       fails on any refused insert. ``tree_many_vrfs`` runs in the
       simulator under ``make test`` and in Verilator under
       ``make test-long``, and prints update latency per family without a
       target. Its simulator run passes in ``make test``. A Verilator run
       of seed 1 with the options of its line reached 9 of the 40 rounds in
       53 minutes on a loaded machine and was stopped, and none has been
       seen to end (known issues).
   * - S3
     - A lone partition of weight 1 with the largest weight at 100 waits
       about 500 visits between steps while the engine idles.
     - serious
     - When no eligible partition has a positive deficit, every eligible
       deficit advances by many rounds in one cycle.
     - Scheduler unit test (idle engine, weight 1 against 100) and
       top-level ``weight_idle`` (median at ``MAX_WEIGHT`` 100 at most twice
       the median at 1).
   * - S4
     - Raising a reservation after the pool is in use leaves it
       unallocatable, and reservations may sum past the class depth.
     - serious
     - A reservation write is refused and flagged when the unused
       reservations plus the maintenance reserve would exceed the words not
       in use.
     - Top-level ``acct_reservation``: reservation writes one word past the
       free words are refused with ``ACCT_STATUS`` and the interrupt and
       keep the old value, one at the edge is taken, and partition 1
       allocates its whole reservation while partition 2 floods the pool.
       ``walk_isolation`` allocates a reservation raised while the pool is
       in use, under a flood of walks and splits.
