Steinkjer-ACL verification
==========================

The block is verified against a transaction-level reference model that knows
only the interface specification. Every result a test sees is compared with a
linear search over the rule-set version that the model holds for the key's
profile in the key's acceptance cycle. Unit tests drive the hardest units on
their own, top-level tests drive the ports of ``sk_acl_top``, SymbiYosys
proves the reclaim and statistics rules at small sizes, Murphi models check
the commit and reclaim protocol, and one-line faults check that the tests can
fail.

Tests are cocotb 2.1 with pyuvm and run on the simulator at fixed seeds with
assertions on. The same tests run on Verilator to measure line and branch
coverage. ``make test`` runs every registered test but five,
``make test-NAME`` runs one in ``build/NAME``, and ``SIM=verilator`` selects
Verilator. The five (``top_lanes_full_rate``, ``top_rewrite_target``,
``top_full_capacity``, ``top_route_capacity_default`` and ``top_deep_walk``)
run at full size or at the default configuration and take 3 to 15 minutes
each on an idle machine and twice that beside CI's other steps, so CI cannot
run them within its half hour, and ``make test-long`` runs
them apart, like the layout runs and the protocol models. ``make test``
measures the throughput target at the smallest capacity that holds a live tree
and the 4,096-rule rewrite (one pipeline of 8,192 rules, because at 4,096 rules
222 of the rewrite's rules find no leaf slot), with one lane in
``top_rewrite_full_rate`` and with two in ``top_lanes_rewrite_full_rate``.
``top_scrub_under_load``, which rewrites and commits a tree at full admitted
load while the scrubber runs, ``top_deep_walk_leaf4`` and
``top_route_capacity_small`` also stay in ``make test``.

Testbench
---------

The top-level testbench wraps ``sk_acl_top`` in ``dv/tb/sk_tb_top.sv``. Its
environment lives in ``dv/env`` and is built from plain pyuvm components.

.. list-table::
   :header-rows: 1

   * - Component
     - Function
   * - Key agent
     - Drives beats at a chosen rate, with TKEEP set in every byte unless the
       test gives a TKEEP of its own, and publishes each accepted beat with its
       cycle and its lanes, each marked as a key, empty or malformed (mixed
       TKEEP bytes). It fails on more than seven beats accepted in any eight
       consecutive cycles and counts the beats of each aligned block of eight
       cycles for ``sk.key.window``.
   * - Result agent
     - Drives ``i_res_tready`` from a pattern (always ready, random, long
       stalls) and publishes every result beat with its cycle, TDATA, TUSER
       and TKEEP.
   * - Image and control agents
     - AXI4 and AXI4-Lite masters from cocotbext-axi. Every write is recorded
       with the cycle of its address handshake and of its first B.
   * - Reference
     - Feeds the control and image writes into the reference model, is told
       of every accepted beat, and has the model meter the beats in
       acceptance order when their results arrive, or earlier when a meter
       command needs the keys ordered before it.
   * - Scoreboard
     - Pairs results with keys and checks them (below).
   * - Watchdog
     - Ends a test that runs past 200,000 cycles, or past the longer limit
       that the test sets, or sees no result for 4,096 cycles while keys are
       in flight.
   * - First access
     - Drives one control write and read at the pins in the first cycle after
       reset.

Reset is applied at the start of every test, and ports are checked to hold
their ready outputs low during reset and their valid outputs low from the
first reset edge on.

Scoreboard checks
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Order
     - Result beats are paired with accepted key beats in acceptance order.
       Each lane that carried a key (or a malformed key) must have its eight
       TKEEP bits set, and its TDATA and TUSER are compared field by field
       with the model's result, route result and meter result for that key,
       red drop included. TUSER bits 63:35 must be zero. An empty lane must
       have TKEEP, TDATA and TUSER zero.
   * - Empty beats
     - A beat whose lanes are all empty is recorded and expects no result
       beat.
   * - Duplication
     - A result that arrives with no accepted key waiting is an error.
   * - Loss
     - A key still waiting for its result at the end of the test is an error.
       Keys in flight at a reset are dropped from the check, because the
       reset discards them.
   * - Latency
     - A key whose result found the port ready in every cycle from its
       acceptance on leaves exactly L = 40 cycles after its handshake. Any
       other key leaves no earlier than that.
   * - Version
     - The model registers a commit at its commit point, the cycle in which
       its B is first offered, so keys accepted in that cycle or later are
       expected to see the new version.

Tests that run keys at full load also check that every window of eight cycles
in that period accepted exactly seven beats.

The harness takes ``LANES`` as a parameter and hands it to ``sk_acl_top``.
With ``LANES = 2`` the base test packs the keys of a test into beats of two,
so a test written for one key per beat runs unchanged with two, and a test
that needs other lane patterns gives each beat's lanes itself.

Reference model and image builder
---------------------------------

The model (``dv/model/skmodel``) keeps every committed version of every
profile: the rules of each tree, the profile's active spill entries and its
default action. It classifies a key by a linear search over that version. The
winner is the matching rule with the lowest priority, ties going to the lower
rule ID, and a spill entry wins over a tree rule of equal rank. It models the
control registers, the commit status codes, region states, the spill entry
states and the error paths.

With two lanes the model classifies the keys of a beat against the versions of
the beat's acceptance cycle, each in its own lane. A malformed lane gives the
bad-key result with the tag of its TDATA. An uncorrectable mark can name one
lane's copy of a row, so only that lane's keys fail on it. Each lane counts its
hits in its own copy of the statistics rows, and a snapshot returns the sums,
each limited to the counter's maximum, with a flag set when it is set in
either copy or the sum is above the maximum.

The model meters every result as the Meters section of the interface
specification gives it (``skmodel/meter.py`` for the arithmetic, clocks and
profiles, ``skmodel/metering.py`` for the state of each meter). Keys are
applied in acceptance order, lane 0 before lane 1, with the clocks and
profiles of their acceptance cycle, and a meter command at b - 40 for a B first
offered in cycle b. For each meter the model keeps the row in key order and,
for rows that an injection made faulty, the error of each bank. A key reads
the banks unless an update of its meter lies within ``METER_WINDOW`` cycles
before it, or lane 0 of its beat is on the same meter, and the failure, the
full row and the reports follow from what it decodes. Each key writes the
banks of its writer lane, and every command the four banks. At two lanes a
failed read queues a repair unless one still waits. The repair writes every
bank and is forwarded until it lands, so it never changes a color. Whether an
earlier repair still waits is known when a cycle without a key, or only cycles
with metered keys, lie between the two failures, and otherwise the model stops
with ``ModelError``.

Two outcomes depend on the sweep's timing, which the specification leaves
free. While the sweep may run over a faulty row, a key or a read may come
before or after the step that rewrites it, so the model keeps both states of
that meter. A result that differs between them is accepted in either form, and
the one the block gave drops the other state. A re-base moves a lagging finish
value to the clock of an unknown step place and never changes a color, so a
read of such a row may return the value the updates left or the clock at any
place where the first step could have moved it, one step moving both values
of a row when both lag. The value read back then stands. Each state ends
where the sweep's bound of 16 ``RULES`` cycles per visit forces the step. A test
that injects errors into the meter banks clears ``METER_CONTROL.SWEEP`` first,
because error reports are not predicted while the sweep may find them, or
reads the row back, or tells the model when the sweep has logged a row
(``meter_sweep_rewrote``).

A plain byte token bucket of the two-rate three-color marker
(``skmodel/token_bucket.py``), which shares nothing with the meter model, checks
its colors on random streams at whole-byte rates, which both keep exactly.
Hand-worked cases cover frames longer than the burst on lagging and leading
rows, frames of length 0, a 16 MiB burst at a lag of 2^30 and a class change.
``make test-model-meter`` runs these tests.

The image builder lays out CutSplit trees from the memory image formats of the
interface specification. Its output is stimulus only. A walker that follows
the image, as the tree pipelines do, checks the builder in the model's own
tests.

The model also keeps every committed version of every route table and the
route select and default next hop of every profile's version, and finds the
route winner by a linear search over the table that the key's profile selects
for the key's family. ``build_route_table`` lays out a route table for the last
pipeline, cutting and splitting on the destination address, with each entry's
next hop as its slot's action index. ``rulegen.route_set`` makes forwarding
tables of one family with nested prefixes, with or without a default route
and with host routes, every entry at priority 128 - n for a mapped destination
length n and wildcards elsewhere. ``rulegen.route_keys`` gives keys inside each
prefix, on its first and last address and one address outside either end. A
plain longest-prefix search (``skmodel/lpm.py``), which imports nothing from
the model, checks the model on these sets in the model's own tests and every
next hop of the route tests. The rule generators make named rule sets of 300 to 2,000 rules in the
styles of an IPv4 firewall, a router ACL and ipchains, their IPv6 forms and
mixtures of both, and one name always gives the same rules. Tests take a whole
set or part of one. ``make test-model-py`` runs the model's own tests with
pytest.

To reach every cut and split level, the deep tests use a rule set of their own
shape (``rulegen.deep_set``). Its destinations give cut 0 and cut 1 something
to part, and a chain of rules under one destination, with nested prefixes,
narrow source prefixes, port ranges and protocols, is left to the split
levels. With ``build_tree(..., deep=True)`` each split keeps in its
largest child about the share of rules that lets every split level left take
off an equal part, so the chain reaches its leaves only after split level 5.

Assertions
----------

Every unit ends with concurrent assertions on its handshakes, queues and
invariants, inside ```ifndef SYNTHESIS``, and every simulator run and coverage
build has them on. Each is disabled while ``i_rst_n`` is low. A reset may last
one cycle, so a check that reads more than one cycle must not compare a value
sampled before a reset edge with one sampled after it. Three rules keep it so:

* A check that reads earlier cycles (``$past``, ``$stable``, ``$rose``) is
  qualified by the reset as sampled in each of them, ``$past(i_rst_n)`` up to
  ``$past(i_rst_n, N)`` for a look back of N cycles. Where the same assertion
  also holds a check of the current cycle alone, only the look back is
  qualified.
* A check whose consequent lies in a later cycle (``|=>``, ``##N``) has
  ``i_rst_n`` in its antecedent.
* A register kept only for checks is reset like control state.

The second rule is needed although ``disable iff`` names the reset. The
simulator evaluates the disable condition with current values, and the
testbench raises ``i_rst_n`` in the time step of the reset edge, so an attempt
that starts at that edge from values sampled before it would not be disabled.
Outside the cycles that a check reads across a reset, every check is as strong
as without the qualifier.

Unit tests
----------

Each unit test has its own cycle-stepped bench and its own reference for the
unit. Names are as registered with make.

.. list-table::
   :header-rows: 1

   * - Tests
     - Unit
     - What is checked
   * - ``ecc_8`` to ``ecc_500``
     - SECDED encoder and decoder
     - Encoding against an independent reference, every single-bit flip
       corrected and every double-bit flip detected, at six data widths.
   * - ``ram_1rw_*``, ``ram_1r1w_*``
     - RAM wrappers
     - Random reads and writes against a dictionary, on flops and on tiled
       macro models.
   * - ``ecc_mem_*``
     - ECC memory and its maintenance slot
     - Initialization sweep, commands for this memory and for others, the
       image and scrub entries in free cycles, the scrub turn after 15 image
       writes, write-backs and their drop rule, no write-back after an
       uncorrectable read, one- and two-bit injection, the status register
       cycle by cycle, reset in traffic.
   * - ``ecc_mem_512x46_lane1``, ``ecc_mem_256x4x29_lane1``,
       ``ecc_mem_2048x500_lane1``
     - ECC memory as the copy in lane 1 of a two-lane build
     - The ``ecc_mem_*`` checks with an image entry of two rows, written
       oldest first, and injection marks of lane 0 ignored.
   * - ``mnt_small``, ``mnt_two``
     - Maintenance head with six real slots
     - Random image rows, scrub commands and injections against a model of
       the head's credits and bus register, the landed counts per burst, the
       order of free cycles in each slot, the scrub turn, write-backs and the
       drop rule, with the data of every row read back by key reads. Every
       entry full with the head out of credit and the scrubber held, then a
       drain. Reset with commands on the bus and entries full. The bus and
       status registers of the tree pipeline are modelled in the bench.
   * - ``mnt_lanes_small``, ``mnt_lanes_two``
     - Maintenance head with six real slots in each of two lanes, behind the
       join
     - The ``mnt_small`` checks with two image credits per memory and the
       copies free in different cycles, the joined status against the
       bench's model of the join in every cycle, the join order of rows and
       scrub reads, reset with a row written by one copy only, single-bit and
       double-bit errors in one copy only, the repair after a corrected key
       read in lane 1, the image rate with both copies busy except slot 7,
       and the copies configuration's counterexamples (see the protocol
       models document).
   * - ``fifo_*``
     - ``sk_fifo`` (the uncorrectable-error log)
     - Random traffic against a queue, full rate and back-pressure.
   * - ``front``, ``front_wide``, ``front_single``
     - Ingress, normalization, root, key line, merge, result queue
     - Admission slot and credit limit, keys at T - 2 to T + 1 around a
       commit point, merge ties, misses, bad keys and errors. Route tables
       chosen by family, shared tables, route and profile commits around the
       commit point, default and fail next hops, errors on the route walk and
       on the action read, and TUSER of every result under back-pressure.
       Beats with full, empty and mixed TKEEP, the key count of every cycle,
       and the result TKEEP.
   * - ``front_lanes2``, ``front_lanes2_single``
     - The same with two lanes, each with its own normalization, key line,
       merge and action memory copy
     - Every test of ``front``, with plain keys paired into beats, errors
       injected into one lane's copy and reports checked per lane, and beats
       whose lanes are full, empty or mixed in every combination, with
       commits between them.
   * - ``split_level0``, ``split_level5``
     - Split level
     - Thresholds and fields at their edges, pass-through, ECC errors,
       maintenance racing keys, reset in traffic.
   * - ``leaf_8x8``, ``leaf_4x64``
     - Leaf
     - Field edges, packing at slot granularity and counts, priority order,
       ECC errors, maintenance racing keys.
   * - ``tree_4x8``, ``tree_1x4``
     - Tree pipeline
     - Walks of random images loaded through the maintenance bus with its
       two register stages, commands for other pipelines ignored, rewrites
       under traffic, a double-bit error on a live path.
   * - ``spill_default``, ``spill_small``, ``spill_odd``, ``spill_lanes2``,
       ``spill_lanes2_small``, ``spill_lanes2_odd``
     - Spill bank
     - Random loads, disarms and commits, the commit boundary, two profiles
       on one entry, reset in traffic. At two lanes: beats with keys in both
       lanes and in either lane alone, both keys of a beat on one entry or
       on two entries of one profile, and the commit boundary in both lanes.
   * - ``update_small``, ``update_wide``
     - Update engine
     - Rows in every memory, refused and unmapped bursts, bounds checks,
       every commit code, image handshakes around a commit, reclaim and held
       writes, the last free region, reset, random updates. The maintenance
       head's credits, image rows ahead of scrub commands, injection marks on
       the armed memory only, strobe faults in the middle and at the end of a
       burst, and commits in the cycle after B. The bench emulates the root,
       the key line and the slots behind the bus, and checks that no row
       lands in a region that a key still holds.
   * - ``update_lanes_small``, ``update_races_lanes_small``
     - Update engine with two lanes
     - The ``update_small`` and ``update_races_small`` checks with two image
       credits per memory and the joined status one cycle later, emulated
       for the last copy.
   * - ``update_route_small``, ``update_route_wide``, ``update_route_single``
     - Update engine
     - Every route commit code and ROUTE_CONFLICT, a route commit that
       activates and retires regions of the last pipeline, route and profile
       commits back to back, against the bench's model.
   * - ``update_races_small``, ``update_races_wide``, ``update_held_release``
     - Update engine
     - The protocol models' counterexamples as directed cases, each driven
       at the cycle of its collision (see the protocol models document).
   * - ``ecc_unit_small``, ``ecc_unit_wide``
     - Scrubber and error logs
     - The scrub walk idle and under load as commands to the head, one
       scrub credit per memory, repairs of corrected key reads ahead of round
       reads, the repair queue's full and duplicate rules, uncorrectable-error
       logging and overflow, injection control, reset in traffic. The bench
       plays the head and the slots.
   * - ``ecc_unit_lanes_small``
     - Scrubber and error logs with two lanes
     - The ``ecc_unit_small`` checks with key reports of both lanes and the
       joined scrub outcomes of both copies, each reported with its lane one
       copy a cycle, the lane in ``CORR_LAST``, its repeats and the log,
       reports of both lanes on one memory in one cycle, and the lane of an
       injection.
   * - ``stats_1024``, ``stats_narrow``, ``stats_flops``, ``stats_full``,
       ``stats_lanes2_1024``, ``stats_lanes2_narrow``, ``stats_lanes2_flops``
     - Statistics
     - Hits at every forwarding distance, random traffic, snapshots under
       load, saturation, reset in traffic, initialization of every row. At
       two lanes the same tests in lane 0, and both lanes on one rule in the
       same cycle back to back, a snapshot in the middle of such a stream,
       random traffic in either lane or both with a reset, a snapshot from the
       first cycle after reset, sums that reach or pass a counter's maximum
       with no lane saturated, and flags and pulses from one lane.
   * - ``csr_default``, ``csr_small``, ``csr_wide``, ``csr_lanes2``,
       ``csr_lanes2_small``
     - Control slave
     - Reset values, refusals, commit timing, back-to-back writes, the spill
       load path, region bounds, interrupts and counters, the ECC and
       statistics registers, the route registers and command forms, random
       traffic, reset in traffic. The event counters with the events of every
       lane in one cycle, and the lane fields of ``CONFIG1``, ``INJECT``,
       ``CORR_LAST`` and ``UE_LOG``, which read as zero with one lane.
   * - ``reclaim_random``, ``reclaim_random_lanes2``
     - Root, key line, region table, commit engine, with one lane and with
       two
     - The reclaim proof's harness under random traffic (see `Formal
       proofs`_).
   * - ``stats_forwarding_random``, ``stats_forwarding_random_lanes2``
     - Statistics
     - The statistics proof's harness under random traffic, with one and two
       lanes (see `Formal proofs`_).

Top-level tests
---------------

Unless noted, top-level tests run with 4 profiles, 1 tree, 8-slot leaves,
2,048 rules and 16 spill entries.

A test of a race or a reset runs keys at full load from about 100 cycles
before the event under test, such as the raced burst, the commit, the held
write or the reset, and writes the rest of its images with no keys running.
Image writes under load are the subject of ``top_update_traffic``,
``top_multi_tree``, the rewrite tests and ``top_scrub_under_load``. The
testbench ends a test at its first error.

.. list-table::
   :header-rows: 1

   * - Test
     - What is checked
   * - ``top_lookup_ipv4``
     - One tree loaded through the image port, keys at full admitted load,
       misses and bad keys.
   * - ``top_update_traffic``
     - One tree rewritten and committed again and again under full load.
   * - ``top_commit_point``
     - Keys of the committed profile accepted at T - 2, T - 1, T and T + 1.
   * - ``top_image_commit_race``
     - Image bursts one cycle before, in and after the commit that names
       their region, and a write held on a DRAINING region until it drains.
   * - ``top_commit_pending_cycle``, ``top_commit_pending_cycle_wide``
     - The cycles in which a commit finds its region's rows pending: image
       address handshakes in every cycle from six before the COMMIT handshake
       to four after the commit point, COMMIT handshakes from twelve cycles
       before a burst's B to three after it, and commits evaluated in every
       cycle around the release of a write held on a DRAINING region. A
       REGION_STATE read in the evaluation cycle gives the unwritten rows that
       decide each outcome. Bursts to another region, and in the wide run to
       a region index 32 away and to the same index of the other tree, must
       not refuse a commit. The wide run has 40 regions and two trees.
   * - ``top_retired_region_write``
     - A write to a region in the cycle after the commit that retired it.
   * - ``top_last_free_region``
     - Two regions and one profile: each update waits for the region the
       previous one retired (2 regions).
   * - ``top_commit_then_write``, ``top_commit_then_disarm``
     - Descriptor writes, disarms and default-action writes right behind a
       commit act on the next version.
   * - ``top_commit_refusals``
     - Every commit status code, SLVERR, the refusal count and the interrupt
       (2 trees).
   * - ``top_default_action_commit``, ``top_default_action_window``
     - Staged default actions go live at a commit point of their own profile.
   * - ``top_bounds_overlap``, ``top_bounds_refusal``
     - Overlapping bounds in a tree memory and in the shared action memory,
       and bounds writes to regions that are not FREE or have rows pending
       (2 trees).
   * - ``top_multi_tree``
     - Two trees and spill entries per profile, one tree rewritten while the
       other stays live (2 trees).
   * - ``top_gate_lookup``
     - A 47-rule deep tree and two spill entries of one profile committed
       together, with keys through cut 0, cut 1, every split level and the
       leaf, both ends of the spill bank and the action read. The same test
       runs on the synthesized netlist (``make gate``).
   * - ``top_route_lookup``
     - Route tables of both families, with and without a default route,
       beside rule trees of the same profiles in pipeline 0, a profile that
       does not route with a tree in each pipeline and a profile with routes
       only. Keys at full load on prefix boundaries, a hitless update of a
       shared table under traffic, every next hop also checked against the
       longest-prefix search (2 trees).
   * - ``top_route_families``
     - An IPv6 table with ``::/0`` and short prefixes beside an IPv4 table
       without a default route, next hops checked against a longest-prefix
       search of the key's own family.
   * - ``top_route_shared``
     - One table selected by four profiles, two by family IPv4 and two by
       IPv6, and route commits at full load until every profile has keys at
       T - 2 to T + 1.
   * - ``top_route_capacity_small``, ``top_route_capacity_default``
     - A table of exactly the route capacity, then a second full table
       written into the other half under traffic and committed (4 trees at
       1,024 rules, and the default configuration).
   * - ``top_route_conflict_t4``, ``sweep_route_t1_l8_r2k_s16_p4``
     - A route-only profile, a rule-only profile and the refused profile
       commit (ROUTE_CONFLICT), at 4 trees and at 1 tree.
   * - ``top_route_backpressure``
     - Routed keys at full rate under random stalls and stalls of 12, 45 and
       250 cycles, TDATA and TUSER in order, exact latency where the port
       was ready.
   * - ``top_route_next_hop_window``
     - Default next hops and route selects at T - 2 to T + 1, two commits of
       one profile back to back, and ``FAIL_NEXT_HOP`` written in
       consecutive cycles with bad keys (2 trees).
   * - ``top_route_commit_refusals``
     - Every route commit code and ROUTE_CONFLICT, the route-form
       ``DESC_WRITE``, ``ROUTE_SELECT`` and ``DEFAULT_NEXT_HOP`` refusals, and
       an image burst racing a route commit (2 trees).
   * - ``top_route_commit_order``
     - Profile and route commits back to back in both orders, and a route
       descriptor written right behind them.
   * - ``top_route_last_region``
     - Each table update waits for the drain of the region that the previous
       route commit retired (2 profiles, 3 regions).
   * - ``top_route_ecc``
     - Single-bit and double-bit errors in a live split node of a route
       table: fail action, fail next hop, log entry and interrupt for the
       keys that read it.
   * - ``top_route_reset``
     - Reset with a route commit and an image burst open, then a first
       access on every port, the route registers at reset, and next hop 0
       until the first commit.
   * - ``top_route_model_cases``
     - The route commit cases of the protocol models: a route descriptor
       naming a profile's live region, every ROUTE_CONFLICT case and the ones
       that pass, a route commit keeping its region and an empty one, route
       commits while the old region drains and at its release, two route
       commits back to back, a route select made current by a spill-only
       commit, and a table taking the region that a profile's tree left
       (2 trees).
   * - ``top_rewrite_full_rate``, ``top_lanes_rewrite_full_rate``
     - Mixed IPv4 and IPv6 keys in every lane at seven beats in eight cycles
       while a 4,096-rule tree image is written through the image port and
       committed: no beat refused a slot, no key without its result, every
       result at exactly L, keys near the commit point that see the new tree,
       and the key and result counters (one pipeline of 8,192 rules, one lane
       and two).
   * - ``top_rewrite_target``
     - The same with a 4,096-rule tree image and every result at exactly L
       (4 trees, 32,768 rules).
   * - ``top_spill_live``, ``top_spill_live_target``
     - A spill rule goes live within 64 cycles of its first staging write
       while the image port streams. In ``top_spill_live`` a 300-rule tree
       image streams while six spill rules are loaded, and the test fails if
       the image ends before the last of them is live.
   * - ``top_spill_patch``, ``top_spill_tie``
     - Spill entries that patch a tree rule under its own ID, and ties.
   * - ``top_spill_two_profiles``, ``top_spill_ownership``
     - Two profiles sharing the spill bank with interleaved loads, disarms and
       commits (64 entries for ownership).
   * - ``top_corner_cases``
     - A commit in the cycle of a key of its profile, fully wildcarded rules,
       keys equal to split thresholds and at ports 0 and 65535 (2 trees).
   * - ``top_backpressure``
     - A 400-cycle result stall at full load, then release, with the latency
       rule above. Then a 120-cycle stall with keys in flight, in which the
       key port must be low from one latency after the stall starts to its
       end and every key accepted before the release must have its result
       within 2 L cycles of it.
   * - ``top_reset``
     - Reset in mid-traffic, in mid-update and while idle, each followed by
       an access on every port in the first cycle after reset. After the
       idle reset a tree is loaded again and keys are checked.
   * - ``top_reset_one_cycle``
     - Resets of exactly one cycle while idle, with keys in flight, and 1, 2, 3
       and 4 cycles after the B of a commit whose profile has keys running,
       each followed by an access on every port in the first cycle after it.
       Keys sent before anything is loaded again get the reset default and
       fail actions and no spill hit, and the event counters, region states,
       bounds, spill entry state and actions show nothing from before the
       reset. The trees, actions and spill entry are then loaded again and
       keys are checked.
   * - ``top_random_init``
     - ``top_lookup_ipv4`` started from a random state of every flop.
   * - ``top_ecc_hot_row``
     - A persistent single-bit error on a hot split node, then a double-bit
       error in a split node that goes live.
   * - ``top_stats_back_to_back``
     - Hits on one rule in every admitted cycle with snapshots taken while
       they run.
   * - ``top_scrub_under_load``
     - Whole scrub passes at the full admission rate while a tree is
       rewritten and committed, with no error seen and L unchanged (1,024
       rules).
   * - ``top_single_bit_every_memory``
     - A single-bit error in a live row of every memory kind, corrected on
       every key that reads it, counted and named in ``CORR_LAST`` (1,024
       rules).
   * - ``top_scrub_rewrite_race``
     - An image row that lands on a row between the scrub read that finds its
       error and the write-back stays, and the write-back is dropped (1,024
       rules).
   * - ``top_repair_race``
     - A corrected key read of an action row queues a repair, and an image
       row to that row lands between the repair's read and its write-back.
       Keys that read the row afterwards see the image row.
   * - ``top_partial_strobe``
     - Bursts at full load with a strobe fault on a middle row and on the
       last row. B is SLVERR, the region's pending count returns to zero, a
       commit naming the region is taken, and keys see the written rows and
       not the discarded ones.
   * - ``top_commit_after_b``
     - A commit whose handshake comes in the cycle after the B handshake,
       for bursts to one memory, to the action memory and across several
       leaf columns, at full load. Every commit is taken. Four 300-rule
       images are written in turn. The last burst of the first is an action
       burst, that of the second a 256-beat burst to the deepest split level
       of a firewall set's tree, and those of the last two 256-beat leaf
       bursts of ACL sets.
   * - ``top_commit_before_b``
     - A commit whose handshake comes in the cycle after a burst's last W
       beat, while its rows are still on their way to their memories, for a
       split, a cut, a leaf and an action burst at full load. It is refused
       with ROWS_PENDING and changes nothing, and the same commit after the
       burst's B is taken.
   * - ``top_bounds_image_race``
     - A bounds write and an image burst to the same region, with address
       handshakes from three cycles before to three after each other. No row
       is written outside the bounds that its region holds.
   * - ``top_scrub_turn``
     - A row with a single-bit error under a long image stream to its memory
       at full load. The write-back lands after 15 image rows, and the image
       rows keep at least 15 of every 16 free cycles.
   * - ``top_image_rate``
     - Rows landed per free cycle of a memory that every key reads, at full
       admitted load, from burst timing and from the landed reports. The test
       fails below one row per free cycle with scrubbing off and below 15 in
       16 with scrubbing on.
   * - ``top_inject_traffic``
     - Injections into one memory while image rows stream to others (2
       trees). Only the armed memory's next row takes the flips.
   * - ``top_network_drain``
     - Image rows waiting in several slots, W beats held and a scrub command
       outstanding for every memory at once, then a drain in which every B,
       row and scrub command completes (1,024 rules, 4-slot leaves).
   * - ``top_network_reset``
     - Reset with commands on the bus and entries full, an access on every
       port in the first cycle after it, then an image written and checked
       through keys.
   * - ``top_stats_saturation_race``
     - Long frames hit one rule in every admitted cycle while snapshots of it
       are taken, and the snapshots add up to the model's hits and bytes.
   * - ``top_full_capacity``
     - A live tree that holds every rule ID, with leaves of every fill from 1
       to 8 slots, then a 4,096-rule tree written into the leaf rows left free
       and committed at the full admission rate. The test checks that the two
       trees together fit the pipeline's leaf slots (one pipeline, 8,192
       rules, so the memories equal those of one pipeline of the default
       build).
   * - ``top_reset_scrub_stats``
     - Reset at the full admission rate with the scrubber running and hits
       counting, an access on every port in the first cycle after reset, then
       the registers at their reset values, the event counters and the
       statistics counting from zero, and a first scrub pass that takes the
       full number of rounds (1,024 rules).
   * - ``top_stats_saturation``
     - Both counters of three rules preloaded close to their maximum, then
       hits at the full admission rate past it. Snapshots return the
       saturated values and flags, raise the interrupt and clear the counters
       (1,024 rules).
   * - ``top_deep_walk``, ``top_deep_walk_leaf4``
     - IPv4 and IPv6 trees in all four pipelines whose keys walk cut 0, cut 1
       and split levels 0 to 5 to the leaf, every bin of ``sk.tree.depth``,
       keys at t and t + 1 for every threshold t of every split node where
       the walk still reaches that node with such a value, and a deep
       rewrite committed while only keys of its profile are admitted (default
       configuration, and four pipelines at 2,048 rules with 4-slot leaves).
   * - ``top_deep_errors``
     - A single-bit error in the cut-0 word on most keys' path, corrected with
       results and L unchanged, counted and named in ``CORR_LAST``. Then
       double-bit errors, one at a time, in a live cut-0 word, cut-1 word and
       split-5 node: the keys that read the word get the fail action with
       ``err_uncorrectable``, ``UE_LOG`` holds one entry with its memory and
       row for each such key, and the interrupt rises and clears (4 trees).

A packet counter cannot reach 2^32 hits in simulation, so
``top_stats_saturation`` writes rows of the statistics RAM directly through the
tile models of its RAM wrapper and gives the model the same values. The test
does not take the counter positions from the statistics row layout of the
interface specification but finds them first. It sends a few hits to one rule,
reads that rule's row and requires exactly one placement of the model's packet
and byte counts that accounts for every bit of the row. A preloaded row bypasses the
shadow counts behind two assertions of the statistics unit,
``a_forward_current`` and ``a_snapshot_counts``, so the harness turns those two
off when its parameter ``STATS_BACKDOOR`` is set, which only this test does.
Verilator ignores the names given to ``$assertoff`` and turns every assertion
off, so on Verilator this test runs without assertions.

The parameter sweep (``sweep_*``) builds the top level at ten points that
together span 1 to 4 trees, 4- and 8-slot leaves, 1,024 to 8,192 rules, 16 to
64 spill entries and 1 to 64 profiles. Each point loads two profiles over every
tree and the spill bank, rewrites one tree under full load and runs keys
against random back-pressure, and every point checks the route register and
commit refusals one table past ``ROUTE_TABLES``, which runs from 1 to 16 over
the points. Points with three or more profiles also route one profile through
the last table. Two more points check the statistics counters at
the edges of the rule ID space. The sweep stops at 8,192 rules, and
``top_rewrite_target`` and ``stats_full`` run at 32,768. Four points
(``sweep_lanes_*``) build the block with ``LANES = 2`` at 1, 2 and 4 trees, and
the statistics point among them runs at 64 profiles and 1,024 rules.

The race, drain, rate and reset tests of the maintenance network read the
head's bus register and the status return through the hierarchy
(``mnt_cmd``, ``scrub_cmd`` and ``scrub_ready`` in ``sk_acl_top``, and lane
0's ``o_mnt_status`` in ``sk_lane``, listed in ``dv/verilator_public.vlt``). ``top_scrub_rewrite_race``
writes a zero row with one flipped bit to a row of a FREE region with
scrubbing stopped, starts the image row for that row with its last W beat
held, and enables scrubbing. The beat is released once the scrub command for
the row is on the bus, so the image row lands after the scrub read and before
its write-back. A written and a dropped write-back both end with the scrub
entry freed, so the test requires the image row to land no later than that
and then reads the row through keys. It does this for a split node, a leaf
slot and an action row at full load.

Every image entry of the block cannot be full at once at the top level,
because the image port feeds one row at a time, so ``top_network_drain``
fills what the port allows and the full case is tested in ``mnt_small`` and
``mnt_two``.

Two keys per beat
~~~~~~~~~~~~~~~~~

These tests build the block with ``LANES = 2`` (``dv/tests_lanes.mk``). Unless
noted they run with 4 profiles, 1 tree, 8-slot leaves, 2,048 rules and 16 spill
entries. They read nothing below the ports except the statistics RAMs of
``top_lanes_stats``, and every expected value comes from the model.

.. list-table::
   :header-rows: 1

   * - Test
     - What is checked
   * - ``top_lanes_full_rate``
     - The throughput target: mixed IPv4 and IPv6 keys in both lanes of seven
       beats in every eight cycles (14 keys) while a 4,096-rule tree image is
       written and committed, with no drop and every result beat at exactly
       L. The test prints the beats and keys taken over the rewrite (4 trees,
       32,768 rules).
   * - ``top_lanes_patterns``
     - Beats with a key in lane 0 only, lane 1 only, both, neither, and a
       malformed lane, in random mixes at full load, under random
       back-pressure and a 300-cycle stall. Every result beat's TKEEP, empty
       lanes zero, no result beat for an empty beat, the credit reached by
       beats with keys while empty beats go in between, and the counters by
       lane. Then beats whose only key lanes are malformed, beside an empty
       lane or in both lanes, each with its result beat.
   * - ``top_lanes_commit_point``
     - A commit, a route commit and a spill commit whose commit point falls on
       a beat of each lane pattern: the committed profile's keys in both
       lanes, in one lane alone, beside a key of an untouched profile, and
       beats with no key or a malformed lane. Each commit is issued so that
       its point falls 3 to 6 cycles after slot 7, which puts accepted beats
       at T - 2 to T + 1, and every key lane of those beats carries a key
       that the commit changes: a tree key that no spill patch covers, a route
       hit, or a hit on the patch being loaded or disarmed. The test fails
       unless such a key was seen for each form with keys in both lanes, in
       lane 0 only and in lane 1 only, in every key lane at every one of the
       four offsets (2 trees).
   * - ``top_lanes_route``
     - IPv4 and IPv6 tables, a profile with both beside its rule tree, one
       with IPv4 routes only and one that does not route, keys of both
       families in both lanes at full load and a table update under traffic.
       Every next hop is also checked against the longest-prefix search
       (2 trees).
   * - ``top_lanes_ecc``
     - Injections into one lane's copy. A single-bit error in lane 1's copy of
       a split node is counted and named with lane 1 in ``CORR_LAST`` only when
       lane 1 reads it, and its repair mends the copy. The same for lane 0's
       copy of an action row. Double-bit errors in one copy of live split
       nodes fail only the keys of that lane, the key in the other lane on the
       same path is correct, and ``UE_LOG`` names the lane. The scrubber finds
       a single-bit error in one copy of a free row, and logs each double-bit
       error with the scrub bit and the lane of its copy and with no entry
       for the other copy. The keys on the live path then fail again in that
       lane only and read the other lane's copy correctly.
   * - ``top_lanes_stats``
     - Both keys of every beat on one rule at full rate with a snapshot in the
       middle, sums past the packet and byte widths from rows preloaded in both
       copies, a packet sum equal to its maximum with no flag, a copy
       saturated by itself, and random preloads and hits in
       random lanes, every snapshot against the model (1,024 rules).
   * - ``top_lanes_commit_then_write``
     - Review row 20: a commit with the spill flag followed by a disarm, a
       descriptor write, a route-select write, a default-next-hop write and a
       default-action write, each of them in turn the first write behind the
       commit and taken in the first cycle the control port allows, with keys
       in both lanes (2 trees).
   * - ``top_lanes_commit_burst``
     - Review row 21: nine commits of both forms back to back behind a bounds
       write and a statistics command, every B within 8 cycles of its
       handshake (2 trees).
   * - ``top_lanes_image_rate``
     - Review row 22: split-5 bursts at full load land one row in every cycle
       free in both copies with full-depth walks in both lanes, with one key a
       beat in either lane, and with lane 1's walks ending early, and 15 in 16
       with the scrubber running. A whole tree is then written while the
       copies are free in different cycles and read through both lanes.
   * - ``top_lanes_stats_after_reset``
     - Review row 24: hits in both lanes on one rule, then a reset and a
       ``STATS_CMD`` for that rule in the first cycle after it. The command is
       busy until the sweep has cleared the statistics rows, and no longer than
       ``RULES`` + 16 cycles, then holds the model's cleared counters, and hits
       in both lanes afterwards are all counted (1,024 rules).
   * - ``top_lanes_last_region_reset``
     - The last free region with keys in both lanes, then a reset in mid-traffic
       with every lane pattern and an access on every port in the first cycle
       after it (1 profile, 2 regions).
   * - ``top_lanes_reset_burst``
     - Reset in the middle of a leaf burst while lane 1's copy writes rows ahead
       of lane 0's. Afterwards the slots of the burst, committed as trees
       without being written again, must match nothing in either lane. A tree
       is then written over the same rows and read by keys in both lanes.
   * - ``top_lanes_reset_one_cycle``
     - ``top_reset_one_cycle`` with keys in both lanes of every beat.

The image rate is measured at the image port, as the difference in burst
duration between 64-row and 16-row bursts, so the fixed delays of the head and
the row assembly cancel. A row lands only when both copies have written it, so
the rate is counted in cycles free in both copies, which at full load with
every key reading the memory is one in eight.

Meters
~~~~~~

These tests are registered in ``dv/tests_meter.mk`` and run with 4 profiles,
1 tree, 8-slot leaves, 1,024 rules and 16 spill entries, with one lane unless
their name ends in ``_lanes2``. Their rule sets are a few hundred rules that
each match one destination host, a share of them IPv6, so a test picks the
rule and the frame length of every key. Every result's TDATA and TUSER is
checked against the model, which applies keys to their meters in key order
with the integer arithmetic of the interface specification, and the tests
add checks of their own, also computed by the model: colors counted in
counters 13 to 15, rows read back by meter read commands, ``UE_LOG`` entries
and the counts of failed results. Where a test needs a key in a given cycle it
plans each beat for the cycle in which it will be accepted, from the phase of
slot 7 that it measures first, and fills the other cycles with keys on other
rules or with beats that carry no key. A profile whose rates are 0 keeps its
clocks at 0, so the rows that a test writes with a meter write command hold
exactly the tokens it chooses. All fourteen passed on the simulator at their
registered seeds, each in 22 to 200 s of wall-clock time with its build
(``top_meter_rate`` the longest), before the specification settled the
repair, the banks that commands write and the re-base. Since then all
fourteen were run again at the same seeds. ``top_meter_commands`` fails,
because the sweep rewrites a lagging row full (it is listed in
``dv/known_failures.txt``), and ``top_meter_banks`` fails on this RTL, where a
key right after a failed read takes the row from before the failure, and
passed with the change that forwards the repair entries until their repairs
have read. The others passed. None of them has run on Verilator, so their
line and branch coverage and their Verilator run times are not known.

.. list-table::
   :header-rows: 1

   * - Test
     - What is checked
   * - ``top_meter_forwarding``, ``top_meter_forwarding_lanes2``
     - A hot rule among keys on other rules, misses and hits of class 0, at
       three shares of the keys, with rates that make about a third of its
       bytes green, a third yellow and the rest red. The test runs until every
       bin of ``sk.meter.forwarding`` for its lane count is hit: each color at
       every distance from 1 to 8 cycles after the previous key on the meter,
       in one lane, and at two lanes for each pair of lanes and for both lanes
       of one beat. At two lanes it then writes a row and sends one beat with
       both keys on the meter for each of the nine pairs of colors, among them
       lane 0 red on a row with a debt and lane 1 green with a smaller frame.
   * - ``top_meter_pass_test``
     - Review row 28. Rows written by commands, then keys: frames longer than
       the burst on rows lagging and leading their clocks, frames of length 0,
       frames of exactly the tokens that a leading row holds and one byte
       more, and a 16 MiB burst on rows lagging by 2^30, by the largest lag a
       live row reaches before the sweep moves it, and by up to one byte
       less than half the modulus, where a full bucket passes any frame, and by
       half the modulus, where the row reads as leading. Each case is also
       checked to give the colors it is built for, and the row is read back.
   * - ``top_meter_class_change``
     - Review row 26. A commit moves the rule of ID 1,023 between classes 3 and
       5. With the sweep off and keys on other rules in every admitted cycle,
       a reset command is aimed at the cycle without a key 1 to 6 cycles after
       the first key of the new class, from a delay learned with read
       commands first. With the sweep on and no other traffic, the rule's row
       is written in the old class lagging by more than 2^30, and the first
       new-class key is placed at 25 offsets around the end of a sweep pass,
       which comes right after the sweep reads that last row. A later key on
       the rule must show the debt of the first key, which a rewrite over its
       update would have cleared.
   * - ``top_meter_commands``
     - Meter read, write and reset commands against a rule that takes most
       keys at full load, until each kind of command has keys on the rule
       accepted at b - 42, b - 41, b - 39 and b - 38 of its B. Then rows
       written with finish values behind their class's clocks by 2^30 + 1,
       exactly 2^30, just under half the modulus in one bucket only, beside a
       committed bucket in debt, and by half the modulus, and one on a running
       clock, read back after two sweep passes: each finish value is moved up
       to its clock exactly when it lags by more than 2^30 and less than
       2^31, and the other one is kept.
   * - ``top_meter_apply``
     - Pairs of ``METER_APPLY`` writes at full load, the second right behind
       the first, with and without new settings staged between them, until
       metered keys were accepted at b - 2 to b + 1 of both. Every second B
       comes at least 40 cycles after the first, and every B within 48
       cycles of its handshake. Red results are dropped or kept as the red
       drop bit in force says. Misses, bad keys, hits of class 0 and hits of a
       rule whose action word is uncorrectable are never metered: TUSER bits
       34:32 of each are zero and their rules' rows read back unchanged.
   * - ``top_meter_ecc``
     - Review row 29, with the sweep off. A single-bit error in a row is
       corrected once, counted and named in ``CORR_LAST``. A double-bit error
       meets a metered key and a second key 1 to 6 cycles later, and then keys
       at all of those distances: one failed result and one ``UE_LOG`` entry
       each time, the later keys metered on a full row. A read command of an
       uncorrectable row answers SLVERR with the full row and is logged as
       found by the scrubber. With the sweep on, a double-bit and a
       single-bit error in rows that no key reads are found by the sweep, and
       keys on the first are then colored on a full row.
   * - ``top_meter_banks``
     - Review row 25. A double-bit error in each of the four banks, in the
       data bits and with the tag bit, written by a meter write command. The
       first key comes in the lane that reads the bad bank, alone in its beat,
       among keys on other rules in every admitted cycle, so the repair waits
       1 to 7 cycles for a cycle without a key. The first beat on the rule
       after it comes 1 to 12 cycles later, once for each distance with keys
       in both lanes, in lane 0 and in lane 1, and so meets the failing key's
       window, the waiting repair or the repaired banks. More beats follow in
       both lanes. The buckets are small, so the keys after the failure are
       green, yellow and red. One result fails each time, one ``UE_LOG`` entry
       names the bank, the reader lane and the row, and the row read back
       matches the model.
   * - ``top_meter_action_fail``
     - Review row 27. Both lanes on one metered rule with lane 1's copy of the
       rule's action word uncorrectable, then, after a commit, lane 0's copy.
       The failing lane's key is not metered and the other lane's update is
       kept, alone in its beat or beside the failing key, on a profile whose
       clocks stand still so that every update shows in later colors.
   * - ``top_meter_full_rate``, ``top_meter_full_rate_lanes2``
     - Every key metered, mixed IPv4 and IPv6, on rules of all fifteen classes
       in every lane of seven beats in eight cycles, while a tree with other
       classes is written and committed, and on until a sweep pass ends in the
       cycles that keys leave free. No slot refused, no key without its
       result, every result at exactly L = 40, and every color seen. The test
       prints the beats, keys and colors of the span.
   * - ``top_meter_rate``
     - Long-run accuracy: three rules offered at least twice their peak rate
       at 1 and 2 Gb/s, 10 and 25 Gb/s, and 100 and 200 Gb/s committed and
       peak. Over 30,000 cycles the green bytes in the results must be within
       1 % of the committed rate and the green and yellow bytes within 1 % of the
       peak rate. One line a setting gives the figures.
   * - ``top_meter_reset``, ``top_meter_reset_lanes2``
     - Reset in mid-traffic with meters active and a ``METER_APPLY`` on its
       way, an access on every port in the first cycle after it, then staged
       settings, clocks and color counters at zero, the sweep on, every row
       full, and frames of length 0 green and others red before any apply. A
       meter read of a rule metered before a second reset, written in the
       first cycle after it, is answered no earlier than the meter rows can all
       be initialized and reads the full row.

Cover points
------------

The top-level tests sample these cover points (``dv/env/coverage.py``). A test
that is written for a bin fails unless the bin is hit during its run, and each
test exports its bins, which ``make coverage`` sums.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - ``sk.key.window``
     - Keys accepted in a window of eight cycles, 0 to 7.
   * - ``sk.key.family``
     - IPv4 and IPv6 keys.
   * - ``sk.result.kind``
     - Hit, spill hit, miss, uncorrectable error, bad key.
   * - ``sk.result.latency``
     - Exactly L, and later after a stall.
   * - ``sk.result.stall``
     - Result stalls of 1, 2 to 7, 8 to 39, 40 to 199 and 200 or more cycles.
   * - ``sk.commit.key_offset``
     - A key of the committed profile accepted at T - 2, T - 1, T and T + 1.
   * - ``sk.commit.outcome``
     - Commits taken and refused.
   * - ``sk.image.commit_offset``
     - An image address handshake one cycle before, in and after the commit
       evaluation that names its region.
   * - ``sk.image.held_release``
     - A write held on a DRAINING region, and its release at the drain.
   * - ``sk.reset.during``
     - Reset while idle, in traffic and in an update.
   * - ``sk.reset.first_access``
     - An access in the first cycle after reset on the key, result, image
       write, image read, control write and control read ports.
   * - ``sk.corner``
     - A fully wildcarded rule, a key equal to a split threshold, ports 0 and
       65535.
   * - ``sk.tree.depth``
     - For each of the four tree pipelines, the deepest level that a key's walk
       read: cut 0, cut 1, split 0 to split 5, or the leaf when the tree is
       one leaf. It is taken from the testbench's walk of the committed image
       for every checked key.
   * - ``sk.route.result``
     - Route hits and misses of IPv4 and of IPv6 keys that have a table.
   * - ``sk.route.walk``
     - A route winner reached through cut levels only, and one reached
       through a split level.
   * - ``sk.route.commit``
     - Route commits taken, and refused with BAD_TABLE, NOT_ARMED,
       REGION_BUSY and ROWS_PENDING.
   * - ``sk.commit.route_conflict``
     - A profile commit refused with ROUTE_CONFLICT.
   * - ``sk.lanes.pattern``
     - An accepted beat with a key in lane 0 only, in lane 1 only, in both,
       in neither, and with a malformed lane.
   * - ``sk.lanes.same_rule``
     - Both keys of one beat won by the same rule.
   * - ``sk.lanes.commit_point``
     - The beat accepted in a commit point's cycle, for a profile commit, a
       route commit and a spill commit, with each lane pattern above.
   * - ``sk.meter.result``
     - Metered results that are green, yellow, red, red and dropped, and a
       key that failed on an uncorrectable meter read.
   * - ``sk.meter.same_meter``
     - Both keys of one beat metered by the same meter.
   * - ``sk.lanes.commit_switch``
     - A key whose result a profile, route or spill commit changes, accepted
       at T - 2, T - 1, T and T + 1 in each key lane of a beat with keys in
       both lanes, in lane 0 only and in lane 1 only.
   * - ``sk.meter.forwarding``
     - A metered key and the color it gets, by its distance in cycles from the
       previous metered key on the same meter (1 to 8) and the lanes of the
       two keys: one lane, lane 0 then lane 0, lane 0 then 1, 1 then 0 and 1
       then 1, and both lanes of one beat.
   * - ``sk.meter.lane_pair``
     - Both keys of a beat metered by one meter, in each of the nine pairs of
       colors.
   * - ``sk.meter.command_offset``
     - A key on a command's meter accepted at b - 42, b - 41, b - 39 and
       b - 38 of a read, a write and a reset command's B.
   * - ``sk.meter.apply_offset``
     - A metered key accepted at b - 2, b - 1, b and b + 1 of the B of a
       ``METER_APPLY`` and of one written right behind it.
   * - ``sk.meter.class_change``
     - A reset command taking effect 1 to 6 cycles after the first key of a
       new class, and the first new-class key accepted 50 or more, 34 to 49,
       and fewer than 34 cycles before the end of the sweep pass that reads
       its row last.
   * - ``sk.meter.bank_error``
     - A double-bit error in each of the four meter banks, in the data bits
       and with the tag bit.
   * - ``sk.meter.error``
     - A corrected and an uncorrectable meter row found by a key, corrected
       and uncorrectable rows found by the sweep, an uncorrectable row read by
       a read command, and a metered rule whose action word is uncorrectable.
   * - ``sk.meter.after_uncorrectable``
     - A key on the meter 1 to 6 cycles after a key that failed on an
       uncorrectable meter row.
   * - ``sk.meter.unmetered``
     - A miss, a bad key, a fail result and a hit of class 0.

The head-and-slot bench samples its own cover points
(``dv/unit/mnt/mnt_coverage.py``), which ``make coverage`` sums with the
others.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - ``sk.mnt.landed_together``
     - Landed reports of two, and of three or more memories in one cycle.
   * - ``sk.mnt.entries_full``
     - Both entries of a cut, split, leaf and action memory full.
   * - ``sk.mnt.write_back``
     - A write-back written, and one dropped after an image row.
   * - ``sk.mnt.zero_credit``
     - An image row waiting at a memory without credit, and a scrub command
       sent past it.
   * - ``sk.mnt.scrub_turn``
     - The scrub entry taking a free cycle after 15 image writes, for a read
       and for a write-back.
   * - ``sk.mnt.join_order``
     - With two lanes, a row landed and a scrub read finished with copy 0
       first, copy 1 first and both in the same cycle.

Protocol models
---------------

The commit, reclaim and write-hold protocol is checked by three Murphi models
in ``model/`` (``make model``, outside CI). One holds the messages and fails
on any message that a state does not expect. The second steps the root
sample, the commit and the drain cycle by cycle with a shortened line (root at
stage 2, last read at stage 4). The third steps an image row through the
maintenance network with the design's latencies and counts it as pending
until its landed report has reached the counts. It also runs with a copy of
the memory in each of two lanes behind the join of their status returns. Each
rule decided in the protocol is also relaxed on its own in a variant, and each
variant must produce its counterexample.

Formal proofs
-------------

``make formal`` runs every proof under ``formal/`` with SymbiYosys but the
two-lane reclaim proof, which takes 21 to 39 minutes, and the deeper two-lane
meter proof and the meter proofs under applied profiles (see
`Meter order proof`_). These run in ``make formal-long``, outside CI like the
protocol models. A proof that fails, is left undecided or passes its time
limit (``FORMAL_TIMEOUT``, 1,800 s, and 3,600 s for the two-lane reclaim
proof, ``METER_FORMAL_TIMEOUT``, 900 s, for each meter task of
``make formal`` and ``METER_FORMAL_LONG_TIMEOUT``, 7,200 s, for those of
``make formal-long``) fails its target, and so does a cover statement that is
not reached. With ``-j4`` the target took about four minutes before the meter
tasks were added, which take about ten minutes of processor time between
them. Proof properties are written as clocked assertions of one expression,
which both Yosys and the simulator accept.

.. list-table::
   :header-rows: 1

   * - Property
     - Harness and size
     - Method
     - Depth
   * - No region becomes FREE while a key that sampled it is between the root
       stage and the last memory read (stage 34), and a retired region is
       FREE within L cycles of the commit point
     - ``formal/reclaim``: ``sk_root``, ``sk_keyline`` (the full line),
       ``sk_region_table`` and ``sk_commit``, 2 profiles, 1 tree pipeline,
       3 regions
     - k-induction
     - 2, unbounded
   * - The same with two lanes, each holding its own key in any cycle, and
       the drain of the two key lines joined as in the top
     - ``formal/reclaim`` with ``LANES = 2`` (``reclaim_lanes2.sby``): the
       same units with two key lines
     - k-induction
     - 2, unbounded
   * - Statistics forwarding loses no increment, and a snapshot returns the
       counters of every operation ahead of it
     - ``formal/stats``: ``sk_stats``, 4 rules, counters of 3 and 5 bits
     - bounded model check
     - 30 cycles from reset
   * - The same
     - ``formal/stats``: 4 rules, counters of 32 and 40 bits
     - bounded model check
     - 24 cycles from reset
   * - The same in each lane, and a snapshot returns the lanes' sums
     - ``formal/stats``: ``sk_stats`` with 2 lanes, 4 rules, counters of 3
       and 5 bits
     - bounded model check
     - 30 cycles from reset
   * - Every metered key gets the color, and every read command the row, that
       the meter's updates applied one at a time in key order give
     - ``formal/meter``: ``sk_meter`` at its ports, 4 rules, 1 lane, profiles
       at their reset value
     - bounded model check
     - 22 cycles from reset (11 cycles of results)
   * - The same with two lanes, lane 0 before lane 1
     - ``formal/meter``: ``sk_meter`` with 2 lanes, 4 rules
     - bounded model check
     - 18 cycles from reset (7 of results), and 20 in ``make formal-long``
   * - The same under two applied profiles, one with refill
     - ``formal/meter``: 4 rules, 1 and 2 lanes (``make formal-long``)
     - bounded model check
     - 50 cycles from reset with one lane (8 cycles of results) and 48 with
       two (6)
   * - The codec gives back the data of every codeword that its encoder
       writes, without an error
     - ``formal/meter``: ``sk_secded_enc`` and ``sk_secded_dec`` at 68 and
       69 data bits
     - bounded model check of a circuit without state
     - 1 (complete)

Reclaim proof
~~~~~~~~~~~~~

The harness ``sk_reclaim_fv`` instantiates the units as the top level wires
them. Keys enter at the root stage in any cycle with any profile. Descriptor
writes and commits carry any profile, region, tree mask and spill flag, and
rows may be pending in any region in any cycle. The one constraint is the
control slave's order: at most one command a cycle, and none in the four
cycles after a commit request, which is the time the commit engine takes to
apply it. A ghost copy of the key line carries the region that each key
sampled at the root stage.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_held_not_free``
     - A region held by a key in stages 3 to 34 is not FREE.
   * - ``a_visible_not_free``
     - A region named by the root-visible descriptor of any profile is not
       FREE, which covers the key at the root stage.
   * - ``a_held_in_range``
     - A held region is below ``REGIONS``.
   * - ``a_reclaim_bound``
     - A region is RETIRING or DRAINING for fewer than L cycles.

Five more assertions make the proof inductive and are proved with it. They
state that valid keys carry the epoch of their stage and that epochs fall by
at most one from stage to stage, that the commit engine has one request in
flight and the epoch runs one ahead of the root until the apply, that a
draining region records an epoch the root has reached and that the first
stages already carry, that a key holding a draining region is older than its
recorded epoch, and that the current and root-visible descriptors of
different profiles name different live regions and match the commit being
evaluated. The proof closes at induction depth 2 with the bitwuzla solver in
three to four minutes. The cover task (depth 28) reaches a key holding a
draining region (step 14) and two regions retired at once (step 18).

With ``LANES = 2`` the harness gives each lane its own key, profile and
bad-key bit in every cycle, its own key line and its own ghost line of held
regions, and joins the two drains with ``drain_join`` as the top does. Every
assertion above holds for the keys of both lanes. The proof closes at
induction depth 2 as with one lane. It took 1,291 s beside the one-lane proof
and two simulations (the one-lane proof took 417 s in that run), and 2,337 s
of wall-clock time (1,840 s of processor time) beside three simulations. The
cover task reaches both cover statements by step 18.

The same assertions run in the simulator as ``reclaim_random``, together
with per-stage and per-region forms written with ``disable iff`` and
implication. It drives 7,200 cycles of random keys, descriptor writes,
commits and pending rows into the harness at full and sparse key rates, with
one reset in traffic. A region model written from the interface specification
predicts every commit status code and checks that a retired region is not
FREE before T + 3 and is FREE by T + L, and that no key it tracks finds its
region FREE. The test fails unless it sees at least 50 commits taken, 20
reclaims, 10 keys at the last read of a draining region, a reclaim that waited
for a full drain and every commit status code.

Statistics proof
~~~~~~~~~~~~~~~~

The harness ``sk_stats_fv`` follows one watched rule through ``sk_stats`` with
arbitrary hits and snapshots and compares the forwarded counter value and
every snapshot of that rule with a shadow counter kept in operation order. At
4 rules the initialization sweep ends in cycle 5, so 30 cycles leave about 20
cycles of arbitrary traffic, enough for every chain of updates that a read
cannot yet see followed by a snapshot of the same rule. A cover task (depth
40) shows that a snapshot after a burst of forwarded hits and a saturated
snapshot are both reached.

The same assertions run in the simulator as ``stats_forwarding_random``,
together with a copy of the shadow counter and both checks for every rule at
once, written with ``disable iff`` and implication, and assertions on the two
input rules of the proof (hits only after initialization, snapshots only when
none is busy). The harness is built with 8 rules and counters of 5 and 20 bits.
The test drives 7,200 cycles of hits on three hot rules and on the others,
with rule IDs at and above ``RULES``, frame lengths from 0 to 65,535 and
snapshot commands. Hits come in 90 %, 40 % and then all of the seven cycles
in eight that can carry a result, with one reset in traffic, and the test ends
with a snapshot of every rule with no traffic. The statistics
unit tests' model, written from the interface specification, checks every
snapshot and that the final ones empty every counter. The test fails unless
it sees at least 100 hits at each forwarding distance of 1, 2 and 3 cycles,
100 snapshots, 20 of the watched rule, 10 whose window split the hits around
it and 5 saturated snapshots.

With two lanes the harness keeps a shadow counter of the watched rule for each
lane, checks each lane's forwarded value against its own shadow, and checks
every snapshot against the sum of the shadows, each sum at most its maximum
with a flag set by either lane or by a sum above the maximum. The two-lane task
lets both lanes hit any rule in every cycle. The proof tasks at both widths
and at both lane counts run on the bit-level engine (``abc bmc3``), which
reaches their depths in a fraction of the SMT engine's time, and the cover
tasks on the SMT engine. The two-lane cover task also reaches a snapshot with counts from both
lanes. ``stats_forwarding_random_lanes2`` runs the same stimulus with a hit in
each lane drawn apart, forwarding distances counted per lane, and the model's
snapshot as the sum of both lanes' hits. It also fails unless at least 100
cycles have both lanes on one rule.

Meter order proof
~~~~~~~~~~~~~~~~~

The harness ``sk_meter_fv`` drives ``sk_meter`` at its ports and checks it
with ``sk_meter_order``, a checker that sees only those ports. The checker
keeps a shadow of every meter row, changed one update at a time in key order:
a key at its result stage, lane 0 before lane 1, and a command in the cycle of
its done. Each key is applied with the specification's arithmetic, with the
clocks and profiles that the checker builds from the applies it sees.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_key_color``
     - A metered key's color and red drop are those of the shadow.
   * - ``a_read_row``
     - A read command returns the shadow's row.
   * - ``a_clocks``
     - Each clock port gives the checker's clock of its cycle.
   * - ``a_command_between_keys``
     - A command's done never comes with a metered key at the result stage.
   * - ``a_done_after_command``
     - A done comes only for a command that was taken.
   * - ``a_apply_spacing``
     - ``o_apply_ready`` stays low for 39 cycles after an apply.

The proofs are bounded, from reset, at 4 rules with banks of flops. Keys in
either lane carry any rule ID below 8, so two IDs share each row, and any
class of profiles 1 and 2, metered or not, in any cycle after the
initialization. Commands read, write or reset any row, one at a time, and the
sweep is switched on and off freely. No error is injected. The first key
reaches the result stage in step 11.

The 32-bit arithmetic makes the proofs slow. Under two fixed profiles, with
frames of up to 7 bytes and written finish values below 32, the one-lane
proof needs nine minutes for eight cycles of results, which can start only 40
cycles after the apply. The CI tasks therefore leave every profile at its
reset value of zero, and write commands set finish values of 0 or 1
and a class below 4. A key then passes only a zero-length frame on a row that
it finds full, and its color shows whether it found the row of another class,
full, or with a leading finish value. A key that takes an older state of its
row, or a row that lost an update, therefore gets another color, and a read
returns another row. The apply tasks apply two fixed profiles as early as the
meter takes them, one refilling at one byte and half a byte a cycle, with
bursts of 4 to 12 bytes, frames of up to 7 bytes and written finish values
below 32, so that keys move the finish values through the meter's adders.
The meter takes the apply in step 2, and keys and commands start in step 37,
so that every key sees the profiles in force, with results from step 42.
These tasks check the assertions from step 37 on (``skip``), because the
solver spent minutes on the empty cycles before. Only the clock ports and the
apply spacing can fail there, and the simulator checks both.

The proofs read a model of the SECDED codec in place of ``sk_secded_enc`` and
``sk_secded_dec``, which stores the data bits and reports no error, because
the parity trees took the solver most of its time. Without injection every
codeword in a bank comes from the encoder or is the zero codeword, and the
codec tasks prove for the meter's row widths that the codec gives back the
data of every encoder output without an error flag, as the model does. They
read a copy of the decoder in which ``$onehot`` is written out, because
Yosys's SystemVerilog reader lacks it.

.. list-table::
   :header-rows: 1

   * - Task
     - Depth
     - Run time alone
   * - ``lanes1``
     - 22
     - 142 to 154 s, and 223 s on a loaded machine
   * - ``lanes2``
     - 18
     - 191 to 251 s, and 278 s on a loaded machine
   * - ``deep2`` (``make formal-long``)
     - 20
     - 706 to 801 s
   * - ``apply1`` (``make formal-long``)
     - 50
     - 539 to 572 s
   * - ``apply2`` (``make formal-long``)
     - 48
     - 2,503 s on a loaded machine, on the meter before its per-value
       re-base and its two repair entries (not run since)
   * - ``cover1``, ``cover2``
     - 24
     - 25 to 32 s and 31 to 65 s
   * - ``cover_apply1``
     - 50
     - 85 to 124 s
   * - ``codec68``, ``codec69``
     - 1
     - 18 to 22 s and 3 s

The proof tasks run on the bitwuzla solver, which took 81 s for 18 steps with
one lane where yices took 3.5 minutes. The cover tasks reach a key that
follows a key of another class on its row at each distance from 1 to 6 cycles
(steps 12 to 17), a read one cycle after a key on its row (step 12) and, with
two lanes, both lanes on one row in a beat (step 13). Under the applied
profiles ``cover_apply1`` (in ``make formal``) reaches the same distances in
steps 44 to 49, and a yellow key on a row that a green key of its class left
in debt one cycle before (step 44).

A fault planted in a copy of ``sk_meter``, which drops the forwarding of an
update three cycles ahead, fails the one-lane task at step 14 on
``a_read_row`` (38 to 43 s) and the two-lane task at step 14 (95 to 105 s). With read
commands left out, the one-lane task fails at step 15 on ``a_key_color``
(43 s). ``meter_order_random`` fails on the same copy.

The same checker runs in the simulator in ``meter_order_random`` and
``meter_order_random_lanes2``, on ``sk_meter_fv`` with the real codec (the
harness's assumptions are compiled only for the proofs), at 8 rules and with
all 15 profiles modeled. The checker adds the assertions in implication form
and the input rules of the proof: a class only after a request, an apply only
while ``o_apply_ready`` is high, and one command at a time. The test drives
8,000 cycles of keys on three hot rules and on the others, with rule IDs at
and above ``RULES``, random profiles applied when the meter takes them,
commands and sweep changes. Keys come in 90 % and then 40 % of the cycles that
can carry a result. Injected single and double errors follow with the sweep
off and keys in 30 % of those cycles, and a reset in traffic ends the run. It
fails unless it sees 3,000 metered keys, 100 keys at each distance from 1 to
6 cycles after a key of the same row, 100 of each color, 100 reads, 100
writes and resets, 5 applies, 10 injections and 5 keys that find an
uncorrectable row, and, with two lanes, 100 beats with both lanes on one row.
Each takes about 10 s. At 32,768 rules the same traffic took 32 s, and its
assertions held.

A row written by a command near an injection is left unchecked until a clean
write, because the sweep may rewrite it full at a time that the ports do not
show. A key or read that reports an uncorrectable error is accepted only on a
row written with an injection, and leaves the shadow's row full. With two
lanes that row stays unchecked until a clean write, because a failure that
finds both repair entries held leaves the faulty bank, and a key in the other
lane may then take the other writer's older row. A finish value that lags its
clock by nearly 2^30 is moved to its clock in the shadow, as the sweep will
move it, and a read may then return either value of that bucket. A row that
lags by 2^30 + 2^29 or more is left unchecked until a clean write, because an
unswept row then soon reads as leading. The shadow looks for such values in
one row a cycle and in every row that an update touches.

``formal/meter/sk_meter_bind.sv`` binds the checker into every ``sk_meter``.
A bench that adds ``formal/meter/sk_meter_order.sv`` and
``formal/meter/sk_meter_bind.sv`` after the meter's files runs the checks on
its own traffic, with the input rules above. The meter unit tests
``meter_1024`` and ``meter_lanes2_1024`` passed with the two files added (201 s
and 322 s on a loaded machine), but their file lists do not include them.

Mutation testing
----------------

``make mutants`` applies each one-line fault of ``dv/mutants/mutants.csv`` to
a copy of the repository and runs the tests named in its row, which must fail.
``dv/mutants/README.rst`` describes the table, the draw and the waivers.

The table holds 67 rows from eight draws. Draws 1 to 4 took their lines from
the whole RTL, draws 5 and 6 from the route lookup, draw 7 from the timing
changes and draw 8 from the lines that the two-lane build changed since
release 1.2. Draw 8 took its 16 rows from the units in turn, and a row on a
line that only a two-lane build elaborates names only tests built with
``LANES=2``. Rows whose lines were removed have left the table. One row is
waived: m068 changes the reset value of the spill bank's per-stage lookup
flags, which only move each lane's carried key, and no level reads a key that
such a flag moved, so the fault is equivalent. A proof of that equivalence on a
miter of both designs was left undecided by ABC's signal correspondence
(``&scorr``, also over four cycles) at ``PROFILES=1`` and ``SPILL=16`` with one
and with two lanes, and by ``dprove`` with two lanes, so the row carries a
waiver and no proof.

Coverage
--------

``make coverage`` runs the registered simulator tests on Verilator with line
and branch coverage (``SIM=verilator SIM_COVERAGE=1``) in
``build/coverage/runs``, with ``COVERAGE_JOBS`` jobs (default 4). Tests with
the same top, files and parameters share one model. Every test names its model
as a prerequisite, so tests run while other models still build, and the tests
of the top-level models start first. The tests named in
``dv/coverage_skip.txt`` are left out, each with its reason, and every one of
them still runs in ``make test``. They fall in two groups.

The first group is left out for its cost, or because Verilator cannot run it
as the simulator does: the sweep points at 4,096 rules and more,
``top_rewrite_target``, ``top_deep_walk`` and ``top_lanes_full_rate``, whose
models are the largest, ``top_full_capacity``, ``top_rewrite_full_rate``,
``top_lanes_rewrite_full_rate`` and ``top_route_capacity_default``, whose runs
are the longest,
``top_stats_saturation`` and ``top_lanes_stats``, which write the statistics
memories through the hierarchy that the coverage models leave hidden, and
``top_reset_known``, which needs a four-state simulator.

The second group reaches no line, branch or cover-point bin that the tests
left in do not also reach. It was computed from the per-test coverage data of
coverage runs on 2026-12-21, by removing tests while the union of the
remaining tests' points stayed the same. The last computation started from the
55 tests that the first group and the earlier computations leave in, which
include the two-lane tests. It used the data of every unit test on its own
model, of the two-lane top-level tests on the two-lane model of two pipelines
(``top_lanes_last_region_reset`` on its own model of two regions), and of
three of the ten one-lane top-level tests. It removed whole models first, the
one that took longest to build first, and kept the two-lane form of a unit
bench, which runs the one-lane checks as well. The missing data of the other
seven one-lane tests can only leave this group smaller than it could be. The
run whose figures are given below reached every point that any of those runs
reached. A change to the RTL or to a test can make a test of this group reach
something new, which the coverage run then misses until the group is computed
again from a run with its entries taken out.

Most of the run's time goes into building the top-level models, so some tests
run in the coverage run only with the parameters of another model, given as
``NAME_COVERAGE_PARAMS`` in ``dv/coverage.mk``. The one-pipeline tests left in
(``top_gate_lookup``, ``top_image_commit_race``, ``top_repair_race``,
``top_reset``, ``top_route_commit_order`` and ``top_spill_tie``) run with two
pipelines, and ``top_deep_errors`` runs with four pipelines of 4-slot leaves.
Each passed there, and by the data of an earlier computation over 96 tests the
tests left in reach every point that these reached on their own models. The
two-lane tests of other parameters that are left in (``top_lanes_patterns``,
``top_lanes_ecc``, ``top_lanes_image_rate``, ``top_lanes_reset_burst``,
``top_lanes_stats_after_reset`` and the four two-lane sweep points) run on the
two-lane model of two pipelines, 4 profiles and 2,048 rules, and each passed
there. They were measured on that model only, so a point that only their own
parameters reach would not be seen. ``make test`` runs every one of these
tests with its own parameters. The 29 tests left in run on 12 models: three
top-level models (two pipelines, four pipelines of 4-slot leaves, and two
pipelines with two lanes) and one model each for ``csr_lanes2_small``,
``ecc_unit_lanes_small``, ``front_lanes2``, ``leaf_4x64``, ``mnt_lanes_two``,
``split_level5``, ``stats_lanes2_flops``, ``stats_lanes2_narrow`` and
``update_small``.

In CI the coverage run and ``make test`` start together, and the tests that
the coverage run makes at their own parameters (``COVERAGE_SHARED``) run only
there. ``make test`` then counts their results from ``build/coverage/runs``,
marked ``(coverage run)`` in its summary, and counts a result that is missing
or older than its own start as a failure. These tests therefore run in CI on
Verilator alone, in two states. ``make test`` run on its own runs them on the
simulator.

The data of the passing runs is merged with ``verilator_coverage`` and
reported per unit (one file of ``rtl/``), overall, and overall without the
exclusions by ``dv/scripts/coverage_report.py``, which also sums the exported
cover points.
The target fails when line or branch coverage of ``rtl/*.sv`` is below 90 %,
when any bin of any exported cover point was hit by no test, when an exclusion
matches nothing, or when a registered test fails that is not a known failure.
A known failure that passes on Verilator counts as a passing run.
Every uncovered point is listed in ``build/coverage/uncovered.txt``.

A line counts as covered when a block that contains it ran. Branches are the
two arms of every ``if`` and of every conditional operator. The macro models
in ``rtl/macros`` and the testbench are outside the figures.
``dv/coverage_exclusions.txt`` lists every exclusion with its reason.

Verilator places line points in procedural blocks only. Continuous
assignments carry none, so the SECDED encoder and decoder, which are built
from them, are measured by their own unit tests (every single and double flip
at six widths) rather than by these figures. Constant functions are evaluated
at elaboration and never run in simulation, and the code inside
```ifndef SYNTHESIS`` guards serves the assertions. Both are excluded.

The figures below come from the ``make coverage`` of a ``.ci/run`` on an idle
8-core machine on 2026-12-21, with four jobs beside the other steps, over the
29 tests that ``dv/coverage_skip.txt`` leaves in, on 12 models. All 29 passed
and every bin of every cover point was hit. Its models and runs took 1,705 s.
Before the two-lane tests were brought into the two groups the run held 55
tests on 40 models, and a CI run had built 8 of them after 30 minutes.

.. list-table::
   :header-rows: 1

   * - Measure
     - Covered
     - Total
     - Percent
     - Without exclusions
   * - Lines
     - 2,409
     - 2,410
     - 99.96 %
     - 98.2 %
   * - Branches
     - 746
     - 747
     - 99.87 %
     - 96.7 %

Every unit reaches 100 % except at these points:

.. list-table::
   :header-rows: 1

   * - Point
     - Why it is not reached
   * - ``sk_csr_read``, the else branch for a register without a read arm
     - Every register that can be read has its own arm, so only write-only
       registers reach the default.
   * - ``sk_ecc_mem``, the default arm of the scrub entry's state
     - The state register holds one of its four named states from reset on.

Not covered yet
---------------

* The first group of ``dv/coverage_skip.txt`` runs on the simulator only, so
  the sweep points at 4,096 rules and more, the 32,768-rule rewrites of one and
  two lanes, the deep walk at the default configuration and the two-lane
  statistics sums from preloaded rows add nothing to the coverage figures.
* The two-lane tests that run on the shared two-lane model were measured
  there only, so the two-lane sweep points add no parameter range to the
  figures.
* The statistics proof is bounded (30 and 24 cycles from reset).
* Every image entry full at once is reached in the head-and-slot bench only,
  because the image port feeds one row at a time.
* A written and a dropped write-back look the same on the status return, so
  the top-level race tests see a drop through the keys that read the row
  afterwards.
* Counter saturation at the top level is reached only from preloaded rows, with
  the two statistics assertions above turned off (every assertion on
  Verilator).
