Design review
=============

The plan was reviewed before design work, independently of its writing and
from the requirements and the plan alone. A second reading of the plan added
cases 10 to 13. Each row gives the failing case, its severity, the fix and the
test or run that covers it. Tests are named as registered with make
(``make test-NAME``), and protocol model runs by their target in
``model/Makefile``. A test marked as not yet written, or as a known failure,
is listed in the README's known issues. Rows are numbered within each table.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - With the root sample two cycles after acceptance, a commit that flips
       the select bits at once changes the version of keys accepted one and
       two cycles before the command.
     - high
     - The cycle in which the commit's B is first offered is the commit
       point. New regions go ACTIVE there, and the flip, the spill load, the
       retirement and the epoch step reach the root stage exactly two cycles
       later.
     - ``top_commit_point`` (keys at T-2, T-1, T and T+1), the ``front``
       unit test, the pipeline protocol model.
   * - 2
     - A spill rule written through the image port waits behind a long image
       burst or a held write and misses its 64-cycle budget.
     - high
     - Spill entries are staged in control registers and loaded by one
       command into a FREE entry. The image port carries memory rows only.
     - ``top_spill_live`` and ``top_spill_live_target`` (22 cycles from the
       first staging write to the commit point, with the image port
       streaming).
   * - 3
     - An image row accepted in the cycle a commit is evaluated lands in the
       region the commit has just made ACTIVE. A held write released as its
       region turns FREE, and a descriptor write racing a commit, do the
       same.
     - high
     - Pending-row counts include an address handshake in the evaluation
       cycle. Descriptors, bounds and spill loads use the in-order control
       port. A landing row is asserted to be in a FREE region.
     - ``top_image_commit_race``, ``top_commit_refusals`` (ROWS_PENDING),
       ``top_last_free_region`` (held write released at drain), the
       ``update_races_small`` and ``update_races_wide`` unit tests (a row in
       the evaluation cycle), ``update_held_release`` (a held write released
       in the cycle of a commit naming its region), the
       landing assertion in ``sk_update``, the message protocol model.
   * - 4
     - Bounds of a FREE region are moved over rows that an ACTIVE region
       uses, or two pipelines claim one range of the shared action memory.
     - high
     - A bounds write that overlaps another region's range in the same
       memory is refused, and action ranges are checked across every
       pipeline.
     - ``top_bounds_overlap`` and ``top_bounds_refusal`` (a tree memory
       within a pipeline and the action memory across two pipelines).
   * - 5
     - With one leaf per row, partly filled leaves need more rows than exist,
       and small configurations have no room for a shadow tree.
     - medium
     - Leaves are packed at slot granularity (first slot and count), and
       every column has its own row address, so a leaf reads row r or r + 1.
     - ``leaf_8x8`` and ``leaf_4x64`` (leaves that cross a row);
       ``sweep_t2_l8_r1k_s64_p64`` (1,024 rules, 64 profiles, an update);
       ``top_full_capacity`` (8,192 live rules with leaves of every fill and
       a 4,096-rule shadow tree in one pipeline's 16,384 slots).
   * - 6
     - A persistent single-bit error in a hot row fills the error log, and a
       later double-bit error loses its address.
     - medium
     - Uncorrectable errors have their own 8-entry log. Corrected errors are
       counted, the last address is kept with repeats suppressed, and the row
       is repaired. Uncorrectable reports win arbitration.
     - ``top_ecc_hot_row``.
   * - 7
     - With 64 credits, long result back-pressure leaves so many results
       queued that later keys leave well after L.
     - medium
     - A key is admitted only while keys in flight plus results queued are at
       most L - 2, and the result queue holds 40.
     - ``top_backpressure``.
   * - 8
     - Spill pending checks and ownership per bank let one profile's pending
       load refuse another's commit, and a stale shadow bit revives an entry
       freed by its old owner.
     - medium
     - A load writes contents, owner and shadow bit at once and only into a
       FREE entry. Commits act only on entries owned by their profile.
     - ``spill_default``, ``top_spill_two_profiles`` and
       ``top_spill_ownership``.
   * - 9
     - The statistics read-modify-write was thought to need a second port
       that ASAP7 lacks.
     - none
     - ASAP7 has 1R1W register-file tiles, and the statistics memory uses
       them.
     - ``top_stats_back_to_back`` and the forwarding proof.
   * - 10
     - A disarm or a descriptor write executed the cycle after a commit
       point changes the version that the commit is still installing, or
       overwrites the bank that is about to go live.
     - high
     - The control port executes no write until the commit has reached the
       root stage. The commit's spill bits, select values and default action
       are captured at the commit point, and descriptor writes choose their
       bank from the select value as of the last commit point.
     - ``top_commit_then_write`` and ``top_commit_then_disarm``, the
       pipeline protocol model.
   * - 11
     - A spill patch with the same priority and rule ID as a tree rule ties
       with it, and the winner is undefined.
     - medium
     - A spill entry wins over a tree rule with equal priority and rule ID.
       The merge and the reference model both apply this.
     - ``front`` unit test (merge rules), ``top_spill_patch`` and
       ``top_spill_tie``.
   * - 12
     - The default action is outside the commit, so keys accepted around a
       change of policy get a default from another version.
     - high
     - Each profile has a staged and a current default action. A commit of
       the profile makes the staged one current, and the value is sampled
       with the key at the root stage.
     - ``top_default_action_commit`` and ``top_default_action_window``, the
       pipeline protocol model.
   * - 13
     - An image write to the region just retired, presented in the cycle
       after the commit point, is refused instead of held.
     - medium
     - A retired region is treated as DRAINING from the commit point, and
       its drain starts two cycles later.
     - ``top_retired_region_write`` (a write offered one cycle after the
       commit point is held and then accepted), ``update_small``,
       ``update_wide``, ``update_races_small`` and ``update_races_wide``.

Not adopted: a check of every level's read address against the key's region
bounds. A malformed image can only misroute its own keys, and it cannot write
a region that a key holds.

Review of the maintenance network
---------------------------------

The maintenance network replaces the row-wide maintenance ports that
``sk_update`` and ``sk_ecc`` drove into every memory with one registered
request bus, a slot at every memory and narrow status returns. The change was
reviewed in the same way before its RTL was written. Rows 12 and 13 were
already settled in the interface specification and the released RTL, and the
network must keep them, so they are tested again on the new design.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 10
     - An eight-row burst to a FREE split region has a partial strobe on its
       fourth row after rows 0 to 2 have landed. If the rest of the burst is
       dropped without a report, its B never comes and the region's pending
       count never clears, so every commit and bounds write naming the region
       is refused until reset.
     - high
     - A row with a partial strobe is discarded and releases its burst and
       region counts as a landed report does. The other rows are written,
       only ever into the FREE region, and the burst ends with SLVERR once
       its written rows have landed.
     - ``top_partial_strobe`` (a partial strobe in the middle and on the last
       row of a burst at full load, then a commit naming the region), the
       ``network-discard-silent`` model run.
   * - 11
     - The last row of a burst lands and B is offered while the region count,
       which sums the reports of several memories in a two-cycle pipeline,
       still holds the row. A COMMIT taken in the next cycle is refused
       although the host waited for B.
     - medium
     - B is offered only once the burst count reads zero in the registers
       from which the region's pending view is derived, at the earliest five
       cycles after the row is written. Rows on the bus, in a slot or with a
       report on the way back count as pending.
     - ``top_commit_after_b`` (a commit in the cycle after B, to one memory
       and to several memories of the region, at full load), ``mnt_small``
       and ``mnt_two`` (landed count timing in the head), the
       ``network-b-at-report`` and ``network-bus-uncounted`` model runs.
   * - 12
     - The region retired by a commit stays ACTIVE until the retirement
       reaches the root stage, so an image address for it in the cycle after
       the commit's B would be refused instead of held.
     - none
     - Not a fault. A region retired by a commit holds writes as a DRAINING
       region does from the commit point's own cycle, and the network keeps
       that rule.
     - ``top_retired_region_write`` (the next update's address in the cycle
       after the commit's B, held until the drain and then written), the
       ``network-no-retiring`` model run.
   * - 13
     - A bounds write for FREE region A finds no pending row while the image
       port takes a burst to A in the same cycle against the old bounds. Once
       another region is moved over the freed rows and committed, A's late
       rows land in it.
     - none
     - Not a fault. The pending view counts an address handshake taken in
       the cycle of the check, and with the network it also counts rows on
       the bus, in slots and with reports on the way back.
     - ``top_bounds_image_race`` (a bounds write and an image address to one
       region in the same cycle), the ``network-bounds-registered`` model
       run.
   * - 14
     - A scrub read of memory M finds a single-bit error while the host
       streams 512 rows to M. The image entry takes every free cycle for
       about 4,000 cycles, so the write-back waits, and M's scrub credit
       stays taken, which also holds back repairs after corrected key reads
       on M.
     - medium
     - After 15 consecutive image writes while the scrub entry waits, the
       scrub entry takes the next free cycle. At full load an image stream
       still gets at least 15 of every 16 free cycles of its memory. A
       write-back is dropped if an image row was written to its row after
       the scrub read.
     - ``top_scrub_turn`` (a corrected row under a long image stream to its
       memory at full load, with the image rate measured), ``mnt_small`` and
       ``mnt_two`` (slot order and write-back drop), the ``network-no-turn``
       and ``network-no-drop`` model runs.

Review of the route lookup
--------------------------

The route lookup was reviewed in its first form, in which each profile's
descriptors carried a kind bit that made a tree either a rule tree or a route
tree. The plan was rewritten after the review: route tables are shared by the
profiles that select them, walked by the last pipeline, and chosen for each key
by its address family.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 15
     - A table holds ``::/0`` to next hop 7 and 10.0.0.0/8 to next hop 4,
       with no IPv4 default. An IPv4 key to 192.0.2.1 is mapped to
       ``::ffff:192.0.2.1``, which lies inside ``::/0``, so it takes next
       hop 7 instead of a route miss. An IPv6 key to ``::ffff:10.1.2.3``
       matches 10.0.0.0/8. No field of a slot can exclude a family.
     - high
     - Each profile selects an IPv4 table and an IPv6 table, and the key's
       ``ipv4`` bit picks one, so the two families never share a table.
     - ``top_route_families`` (an IPv6 table with ``::/0`` and short
       prefixes beside an IPv4 table without a default route, every next hop
       also checked against a longest-prefix search of the key's family).
   * - 16
     - The default next hop of profile 5 is A with B staged, and a commit of
       profile 5 has its commit point in cycle 100. A key accepted in cycle
       99 misses in the old table and, about 36 cycles later, reads B, a
       value of a version it never saw. Two commits, or two fail next hop
       writes, a cycle apart would need three values at once.
     - medium
     - The route select, the selected table's descriptor and both next hops
       are sampled at the root stage with the rest of the key's version and
       carried with the key. The fail next hop follows the fail action.
     - ``top_route_next_hop_window`` (keys at T-2 to T+1 around a commit that
       changes the default next hop, two commits of one profile as close as
       the control port allows, ``FAIL_NEXT_HOP`` written in consecutive
       cycles under traffic).
   * - 17
     - Sixteen profiles that route by one 2,000-prefix table need 32,000
       leaf slots before replication, half of the block. At 1,024 rules and
       four trees a pipeline has 512 slots, so a 2,000-prefix set cannot be
       loaded, and no capacity was stated.
     - medium
     - Route tables are separate descriptors, shared by every profile that
       selects them and changed for all of them by one route commit. They
       live in the last pipeline's regions, and the specification gives the
       route capacity of each shipped and swept configuration.
     - ``top_route_shared`` (one table selected by several profiles, a route
       commit under full traffic with keys of every selecting profile around
       the commit point), ``top_route_capacity_small`` and
       ``top_route_capacity_default`` (a table that fills the route capacity,
       with its hitless update).
   * - 18
     - At ``TREES = 1`` a profile with a 1,000-rule tree has no pipeline
       left for a route table, and a route table leaves only the spill bank
       for its rules.
     - medium
     - Stated in the specification. A profile commit that would leave an
       enabled route select and a valid last-pipeline descriptor current
       together is refused with ROUTE_CONFLICT, so no family silently loses a
       rule tree.
     - ``sweep_route_t1_l8_r2k_s16_p4`` (a route-only profile, a rule-only profile and the
       refused commit at ``TREES = 1``), ``top_route_conflict_t4`` (the same
       refusal at ``TREES = 4``).
   * - 19
     - With the result port held for 30 cycles at full rate, up to 34
       results queue in a 64-bit result queue, and their route results are
       lost or leave with another key's TDATA.
     - low
     - The result queue stores 96 bits a result, the 64 result bits and the
       32 route bits.
     - ``top_route_backpressure`` (random and long stalls with routed keys,
       TDATA and TUSER of every result checked in order).

Review of two keys per clock
----------------------------

The two-lane design was reviewed from the requirements and the plan with its
section on two keys per clock: two keys a beat in lanes with copied memories,
shared control state, joined maintenance status and statistics per lane.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 20
     - A commit with the spill flag has its commit point in cycle 104 and its
       flip at the root stage in 106. A disarm of an entry of that profile in
       105 would take the entry out of the version acknowledged in 104, and a
       descriptor or route-select write in the gap would change the version
       going live.
     - not a fault in the specification
     - Already specified and built: descriptor writes go to the bank that is
       shadow after the commit point, and a descriptor, disarm or
       default-action write after a commit executes no earlier than two
       cycles after its B. Both lanes sample the root in the same cycle, so
       both keys of a beat see the same version.
     - ``top_lanes_commit_then_write`` (disarm, descriptor, route-select and
       default-next-hop writes in the first cycle the control port allows
       after a spill commit, keys in both lanes around the commit point),
       ``top_lanes_commit_point``.
   * - 21
     - Nine ``COMMIT`` writes in cycles 0 to 8, each queued D cycles behind
       the one before, would give the ninth B 9 cycles after its handshake.
     - not a fault in the specification
     - Already specified and built: the control port holds every write while
       a B is outstanding, so each commit is handshaken after the previous B
       and acknowledged within 8 cycles of its own handshake. Lanes change
       nothing here.
     - ``top_lanes_commit_burst`` (nine commits of both forms back to back
       behind a bounds write and a statistics command, every B within 8
       cycles of its handshake).
   * - 22
     - At full load with full-depth walks in both lanes, slot 7 is the only
       cycle free in both copies of a memory. With the join the credit loop
       is longer than eight cycles, so with one row in each copy's image
       entry the next row misses the next slot 7, and a burst lands one row
       in 16 cycles.
     - medium
     - Each copy's image entry holds two rows, and the head holds two image
       credits per memory. The loop spans 9 cycles, from the last copy's
       write in w to the next row valid in every copy in w + 8. One row per
       entry would reach the next slot 7 with no margin, and not at all when
       the last copy wrote in a free cycle of its own, whereas the second row
       is already waiting in every copy.
     - ``image_rate_slot7`` in ``mnt_lanes_small`` and ``mnt_lanes_two``
       (both copies busy except slot 7, a row landed in every such cycle, and
       64 rows in 66 such cycles with a scrub read and its write-back
       waiting), ``random_traffic`` and ``join_order`` there (copies free in
       different cycles), ``image_credit_loop`` in ``update_lanes_small`` (two
       rows in every credit loop, one in every free cycle of eight), the
       ``mnt_lanes`` model run, and ``top_lanes_image_rate`` at the top level
       (full-depth walks in both lanes, one key a beat in either lane, lane
       1's walks ending early, and the scrubber on).
   * - 23
     - Lane matchers that read the shared spill entries (64 of about 500
       bits) and lane root samples that read both banks of every profile's
       descriptors give each lane about 40,000 inputs at the default size and
       68,000 at 64 profiles, on single-cycle paths across half the
       floorplan.
     - medium
     - ``sk_root`` samples once per lane and sends each lane only its key's
       descriptors and version fields. ``sk_spill`` keeps the entries once,
       with one search per lane that takes the lane's key once and carries it
       along its own levels. No port of ``sk_lane`` carries a shared table.
     - ``spill_lanes2``, ``spill_lanes2_small`` and ``spill_lanes2_odd`` (two
       lane searches over one copy of the entries), ``front_lanes2`` and
       ``front_lanes2_single`` (each lane's normalization, key line and merge
       fed only through the lane ports from one root sample), ``make synth`` of
       ``rtl/cfg/lanes2.cfg`` with no negative slack, and the pin counts of
       ``sk_spill`` and ``sk_root`` in the ``spill_lanes2`` and
       ``root_lanes2`` layout runs (``make pnr``). ``sk_lane`` has no layout
       run, so its own pin count is not measured.
   * - 24
     - A ``STATS_CMD`` in the first cycles after reset would read a row that
       the initialization sweep has not yet cleared and meet the sweep's
       write on the write port.
     - not a fault in the RTL
     - Already built: a snapshot is issued only after the sweep has ended,
       and the specification says so. With two lanes one sweep counter clears
       every lane's memory in the same cycles, and the snapshot waits for it.
     - ``stats_lanes2_1024``, ``stats_lanes2_narrow`` and
       ``stats_lanes2_flops`` (``lanes_snapshot_during_init``: a snapshot in
       the first cycle after reset, with hits in both lanes before the reset,
       busy until the sweep ends, then zero counters and no lost hit of
       either lane afterwards), and ``top_lanes_stats_after_reset`` at the top
       level, also with hits in both lanes before the reset.

Review of meters
----------------

The meters were reviewed from the requirements and the plan with its section
on meters: two-rate three-color meters per rule ID in byte virtual time, one
meter unit outside the lanes, a four-bank tagged memory with two lanes, and L
of 40. The budgets that the review recomputed held (L of 40, at most 35 keys
in flight, 512 tiles a bank, the meter loop at about 2.0 ns, W of at least 28
bits for a sweep pass of 524,288 cycles).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 25
     - With two lanes, rule x lives in writer 0's rows and lane 0's copy of
       writer 1's row takes a double-bit error, tag bit included. A lane-0 key
       fails and rewrites writer 0's rows only, with a tag from the corrupt
       codeword, so later lane-0 keys fail again until the sweep comes by,
       while a lane-1 key takes writer 1's stale row and no error.
     - high
     - An uncorrectable read queues a repair that writes the full row to all
       four banks with equal tags. It waits in a repair entry that takes the
       next cycle with no key, ahead of host commands and the sweep, and is
       forwarded like an update until it lands.
     - ``top_meter_banks`` (a double-bit error in each of the four banks, in
       the data bits and with the tag bit, the first key in the lane that
       reads the bad bank and keys in both lanes at every distance from 1 to
       8 cycles after it: one failed result, one ``UE_LOG`` entry, no failure
       after the repair, every color against the model).
   * - 26
     - A commit moves rule x from class 3 to class 5. The sweep reads x's old
       class-3 row while a class-5 key is in flight, takes clock V3, and then
       applies the lag test to the class-5 row that forwarding supplies,
       writing a finish value that leads V5 by up to half the modulus. A host
       reset behind such a key goes wrong the same way.
     - high
     - Reset and the rewrite after an uncorrectable read write class 0 with
       finish values 0, which every class reads as full, so neither needs a
       clock. The lag test uses the class of the row read from memory, and a
       finish value that lags is moved to that class's clock for a key in the
       step's place, the rest of the row being kept. A sweep step whose row
       forwarding replaces writes nothing.
     - ``top_meter_class_change`` (reset commands aimed at 1 to 6 cycles after
       the first key of the new class, and the first new-class key placed at
       25 offsets around the sweep's read of a lagging old-class row, each
       followed by a key whose color shows the row left behind),
       ``top_meter_commands`` (re-base after two sweep passes at the edges of
       the lag test).
   * - 27
     - Both keys of a beat hit rule x and lane 1's copy of x's action word is
       uncorrectable. Lane 1 fails and writes nothing, and lane 0's green
       update is dropped as well because the rule IDs matched, on every such
       beat.
     - medium
     - The lanes are paired on their metered bits. With both metered, lane 1
       writes the state after both updates, and with one metered, that lane
       writes its own.
     - ``top_meter_action_fail`` (lane 1's copy of the action word
       uncorrectable, then lane 0's, with both lanes on the rule and either
       lane alone, on a profile whose clocks stand still so that a lost update
       shows in the later colors).
   * - 28
     - Leaving out the max of the pass test passes a 9,018-byte frame at a
       burst of 1,518 on a row lagging by 100,000. Requiring both (n <= B)
       and (T <= V + B - n) fails a full 16 MiB bucket once lag and burst
       together pass half the modulus.
     - medium
     - The pass test is (n <= B) when T <= V and (T <= V + B - n) otherwise,
       each modulo 2^W.
     - ``top_meter_pass_test`` (frames longer than the burst on lagging and
       leading rows, frames of 0 and of exactly the tokens left, and a 16 MiB
       burst on rows lagging by 2^30, by the largest lag before the sweep
       rewrites a row, and by up to half the modulus, set by meter write
       commands).
   * - 29
     - With one lane, key k on x reads a double-bit error and keys k + 1 to
       k + 4 read the same row before k's rewrite lands. One reading of the
       plan never rewrites the row, another fails and logs all five keys.
     - medium
     - A row taken from forwarding replaces the read, whose ECC outcome is
       then ignored. The rewrite after an uncorrectable read is the one
       exception to a fail result leaving its meter unchanged, and the error
       is logged once.
     - ``top_meter_ecc`` (a double-bit error met by a key and a second key 1
       to 6 cycles later, and by keys at all those distances: one failed
       result and one ``UE_LOG`` entry each time and the later keys metered on
       a full row, and a double-bit error found by the sweep).
