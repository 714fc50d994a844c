Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan and the
requirements added cases S1 to S4. The table keeps each case that held for
the plan, the fix and what covers it. "Not yet covered" names what is
missing.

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
     - Scheduler unit test (full completion ring) and the top-level test of
       a full completion ring on one partition while another runs.
   * - R4
     - A VRF moved to another partition while a walk is suspended lets the
       resumed walk write stale next hops, and node accounts move.
     - serious
     - A map write is refused and flagged unless the VRF is empty and no
       command for it is queued, suspended or running.
     - VRF map unit test, the top-level map refusal test, and an unbounded
       proof of the refusal rule at the proof size (``make formal``).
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
       command elsewhere).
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
       and without a tenfold flood, the second with walks and splits in
       the flood and the victim's reservation allocated during it. A walk
       chunk ends at its next node while another partition is eligible, so
       a flood of walks holds the victim for about one node at a time. The
       medians are in the README's results table.
   * - R8
     - The grant bound ignores a deficit driven far below zero by a step
       dearer than the quantum, and the scrubber's frames.
     - serious
     - The bound counts ``ceil(C / w)`` rounds, the round length and the
       scrubber's frames.
     - Scheduler unit test checks every grant against the bound in rounds.
       A bounded proof at depth 34 (``make formal``) reaches about three
       steps. Scrubber frames are not modelled, because the scrubber is not
       built. Top-level ``walk_weights`` checks every command of a partition
       at weight 1 and then 255 against the bound while a partition at the
       other end of the range walks in chunks of B frames.
   * - R9
     - Seven IPv6 levels fill at about 19K routes in one VRF loaded in
       address order.
     - serious
     - Eight IPv6 levels. IPv4 memories sit on stages 2 to 7.
     - Lane unit test and top-level tests use eight IPv6 stages.
       ``tree_capacity`` fills one VRF per family in ascending and in
       descending order at the reduced size and prints the entries at the
       first refusal against the specification's per-VRF figure. At the
       reduced size the leaf class runs out before any tree is full: in
       ascending order the first refusal was no space at 38,475 IPv4 and
       37,009 IPv6 routes, with the leaf class at its reserve and the IPv4
       root, in its top stage, holding one entry (simulator, seed 1). The
       full-size figure is not measured.
   * - R10
     - A shadow word between allocation and link, and the maintenance
       reserve, belong to none of tree, free list and deferred free.
     - minor
     - The reserve is a floor on the free list. A word counts as tree from
       allocation to unlink.
     - Allocator unit test checks free plus deferred plus allocated equals
       the class depth. A bounded proof at depth 30 (``make formal``) covers
       admission and pops but not a return from deferred free. The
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
     - Top-level ``walk_latency`` prints the median and 99th percentile of
       covering inserts and deletes on a random table against the update
       target.
   * - S1
     - An AXI error during a suspended insert drops it. The host sends it
       again, the engine sees the start entry and treats it as a replace,
       and the boundary keeps a stale next hop.
     - serious
     - An AXI error stops fetching only. Every fetched command runs to its
       end and its completion is kept until it can be written. Restart
       resumes fetching at ``CMD_CONS``.
     - Host unit test and the top-level AXI error and restart test.
   * - S2
     - Class depths set from minimum fill run out when routes are spread
       over many VRFs, because every VRF has a root that may hold one entry.
     - serious
     - Each level is sized for the worst spread, with one root per VRF and
       the reserve. The depths are listed in the specification.
     - The depths follow from the rule in the interface specification.
       A load test over many VRFs needs splits and is not yet covered.
   * - S3
     - A lone partition of weight 1 with the largest weight at 100 waits
       about 500 visits between steps while the engine idles.
     - serious
     - When no eligible partition has a positive deficit, every eligible
       deficit advances by many rounds in one cycle.
     - Scheduler unit test (idle engine, weight 1 against 100).
   * - S4
     - Raising a reservation after the pool is in use leaves it
       unallocatable, and reservations may sum past the class depth.
     - serious
     - A reservation write is refused and flagged when the unused
       reservations plus the maintenance reserve would exceed the words not
       in use.
     - Not yet covered. Reservations and caps are not built. The rule is in
       the interface specification and the case is in the test plan.
