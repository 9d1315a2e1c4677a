Protocol models
===============

The commit, reclaim and write-hold protocol of ``sk_update`` is model-checked
in Murphi before its RTL is written. Two models in ``model/`` check it at the
smallest size at which its requests collide. The message model
(``commit_messages.m``) has no clock and lets every event happen in any order
that the protocol allows. The pipeline model (``commit_pipeline.m``) advances
the root sample, the commit point, the delayed apply, the epoch delay line and
the drain check together, one rule per clock, with every input chosen freely
in every cycle.

Both models are run by ``make -C model``. It needs the Debian package rumur
and a C compiler. The generated verifiers are compiled with ``-O2 -mcx16``,
and everything they produce goes to ``build/model/``. The models run with four
threads. The counterexample runs below use one thread, which keeps the search
order, and so the first error found, the same from run to run. A run fails if
a property fails, if a cover point is never reached, if the verifier does not
report a complete search, or if it runs past five minutes.

Message model
-------------

Keys and commits travel to the root in one in-order channel. An accepted
commit puts an apply message into that channel at its commit point, behind
every key already accepted, so keys ahead of it sample the old version and
keys behind it sample the new one. The apply message makes every change that
the design makes at T + D: it flips the select bits of the masked trees, loads
the spill active bits from their shadow bits, installs the staged default
action, increments the epoch and turns RETIRING regions into DRAINING ones
that record the new epoch. Keys that have sampled the root wait in a second
in-order channel until they leave, and they hold the region and spill entries
they sampled until then.

An image write is checked when it arrives. A write to a FREE region is
accepted and adds a pending row, a write to an ACTIVE region is refused, and a
write to a RETIRING or DRAINING region is held at the head of the address
channel until its region is FREE (accepted) or ACTIVE (refused). Rows land one
at a time at any later step. The control port executes descriptor writes,
empty-descriptor writes, spill loads and disarms, default-action writes and
commits. It stays busy from a commit's point until the commit's apply message
has reached the root.

A message that arrives in a state that does not expect it stops the run: a row
landing in a region that is not FREE, an apply that finds its old region in
any state other than RETIRING, a drain that frees a region or entry that a key
still holds, a key that samples a region that is neither ACTIVE nor RETIRING,
and a refusal of a write to a region that the committed version does not name.

The model has no clock, so a key could stay in flight while the epoch wraps.
The bound on key lifetime is therefore assumed: a commit is enabled only while
every key past the root is less than half the epoch range behind the epoch
that the commit installs. The pipeline model checks this bound cycle by cycle.

Deadlock freedom is checked by a rule that stops all traffic for good at any
step. From then on no key, image write or control write is offered, and every
rule still enabled moves the protocol forward. The verifier reports any state
from which no rule can fire, and the only rule that may fire in a finished
state requires that no write is held, the control port is free and no region
or spill entry is retiring, draining or waiting for rows.

Pipeline model
--------------

The pipeline is shortened. A key accepted in cycle a (stage 0) samples the
root at stage 2 in cycle a + 2, so D = 2 as in the design, and makes its last
region read at stage 4 instead of stage 34. It holds its region and spill
entries from stage 2 through stage 4. Every table is a register read at the
start of a cycle and written at its end, and one rule evaluates the whole
cycle from the inputs of that cycle:

* key accepted or not;
* an image address for either region, or none;
* a row landing for either region with a pending row, or none;
* one control write: descriptor, spill load, spill disarm, default action or
  commit with any tree and spill flags, or none.

The root key samples the select bit, the selected descriptor, the spill active
bits, the live default action and the epoch. A DRAINING region or spill entry
whose epoch no key in stages 2 to 4 is older than turns FREE at the end of the
cycle. A held image write is checked again in every cycle and is accepted in
the first cycle in which its region reads FREE. A commit is decided in cycle T
on the registers of T plus an image address handshake of T. Its apply is made
at the end of T + 1 and is visible from T + 2. The control port executes its
next write in T + 2 at the earliest.

The model also counts, for each retired region, the cycles since its commit
point, and for a held write the cycles it has been held. It stops with an
error if a region retired at T is not FREE in cycle T + 5 or a write is held
for more than four cycles, whatever the traffic. For the design's pipeline the
same bound is FREE by cycle T + 35 (T + last read stage + 1).

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Item
     - Message model
     - Pipeline model
   * - Profiles
     - 1
     - 1
   * - Trees
     - 1
     - 1
   * - Regions of the tree
     - 2, symmetric
     - 2
   * - Spill entries
     - 1
     - 1
   * - Pending rows per region
     - at most 1
     - at most 1
   * - Default action values
     - 2
     - 2
   * - Epoch
     - 2 bits
     - 2 bits
   * - Keys in flight
     - up to 2 before the root and 2 past it
     - one per stage, stages 1 to 4
   * - Descriptor values
     - empty or either region
     - either region (empty at reset)

Left out
~~~~~~~~

A second tree was tried in the message model, which explored 41 million
states in five minutes without finishing, so it is left out. Every tree has its own
region table, descriptor banks, select bit and armed bit. What trees share is
the control port, the commit point, the apply and the epoch, and these are
exercised by commits that carry only the spill flag. Both models flip every
masked select bit in the same step as the rest of the apply.

A second spill entry and a second profile are left out because entries do not
interact. The commit acts on each entry owned by its profile through one owner
compare, and is left to simulation.

The models leave out the W channel and B responses of the image port, bounds
checks, row assembly, maintenance-slot arbitration, scrub rewrites, ECC and
reset. A row may land in any later step or cycle, which includes every timing
that the maintenance slots can give it. The cycles in which a commit is
evaluated before its commit point are not modelled, because every check is
made on the state of cycle T. An evaluation that checks the armed bits and
region states earlier is still correct, since only the control port can move
a region out of FREE and it is busy with this commit, but the pending-row
check must be made in T.

The pipeline model checks the rules for a pipeline from stage 2 to stage 4.
They depend on the pipeline's length only through the reclaim bound above and
the epoch width below.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Check
     - Error reported
   * - Ownership
     - A row lands only in a FREE region and never in a region that a key
       between root sample and last read holds. A spill entry is loaded only
       when no key reads it. A region or entry is freed only when no key
       holds it.
     - ``row lands in a region that is not free``,
       ``row lands in a region that a key holds``,
       ``spill entry loaded while a key reads it``,
       ``region freed while a key holds it``,
       ``spill entry freed while a key reads it``
   * - Data
     - At the root sample, the descriptor, spill eligibility, default action
       and epoch equal the version committed last before the key was
       accepted. That version comes from a reference that records only what
       the host wrote and which commits were accepted. The sampled region is
       ACTIVE or RETIRING.
     - ``key sees a version other than the one current at its acceptance``,
       ``key samples a region that no commit holds``
   * - Order
     - The epoch sampled at the root is never behind that of the key accepted
       just before it.
     - ``key sees an older version than a key accepted before it``
   * - Refusal
     - A write is refused only for a region that the committed version names.
     - ``write refused to a region that is not committed``
   * - Progress
     - Message model: no deadlock once traffic stops. Pipeline model: the
       reclaim and hold bounds above.
     - ``deadlock``,
       ``retired region not reclaimed within the bound``,
       ``image write held longer than the reclaim bound``

Every cover point below must be reached, or the run fails.

.. list-table::
   :header-rows: 1

   * - Model
     - Cover point
   * - Message
     - A key accepted before a commit samples the root after the commit
       point. A commit passes keys in flight. A commit switches the default
       action. A write is held on a RETIRING region. A held write is accepted
       once its region is FREE. A commit keeps its tree's current region. An
       update reuses a drained region. A commit is refused for pending rows,
       and while its region drains.
   * - Pipeline
     - A key is accepted in the commit cycle, one cycle before it (sampling
       the old version in the apply cycle) and two cycles before it. A write
       is held in T + 1. A held write is released in the cycle its region
       turns FREE, also in the cycle of a commit naming that region, which is
       then refused. A row accepted in the commit cycle refuses the commit. A
       descriptor write and a disarm of an active entry execute in T + 2. A
       commit switches the default action. A commit keeps its tree's current
       region. A commit is refused while its region drains. An update reuses
       a drained region.

Results
-------

Both models pass with the rules as decided. The figures are from
``make -C model`` with four threads. The time depends on the load of the
machine and is given for a quiet one and a busy one.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
   * - Message
     - 10,423,872
     - 69,060,064
     - 40 s to 94 s
   * - Pipeline
     - 767,104
     - 23,537,536
     - 40 s to 80 s

Counterexamples
~~~~~~~~~~~~~~~

Each model has one constant per rule below. ``make -C model variants``
relaxes each rule on its own and checks that the verifier reports the error
shown, so a model that loses the power to find it fails the run.

.. list-table::
   :header-rows: 1

   * - Rule relaxed (target)
     - Counterexample
     - Rule that prevents it
   * - Control writes after a commit run at once (``messages-no-hold``)
     - A descriptor write that follows an accepted commit executes before
       the commit reaches the root, so it lands in the bank that the commit
       is about to select. The next commit activates the written region
       without retiring the one the first commit activated, which stays
       ACTIVE for good, and image writes to it are refused although no
       committed version names it. Searches with more threads also find a
       spill load or default-action write that overtakes the apply and
       changes the version that keys accepted after the commit see.
     - The control port executes no write until the commit has reached the
       root.
   * - Descriptor write allowed in T + 1 (``pipeline-hold-one``)
     - A commit at T installs region 0. In T + 1 a descriptor write naming
       region 1 goes to the bank not selected, which is the bank the commit
       is about to select. The key accepted in T samples region 1, which is
       FREE.
     - No control write executes before T + D.
   * - Old region stays ACTIVE until the root (``messages-no-retiring``,
       ``pipeline-no-retiring``)
     - After a commit that replaces a tree's region, an image write to the
       old region is refused (in T + 1 in the pipeline model), although the
       committed version no longer names it.
     - The old region is RETIRING from the commit point, and writes to it are
       held.
   * - Old region drains from the commit point (``messages-drain-at-commit``,
       ``pipeline-drain-at-commit``)
     - The region retired at the commit point starts to drain at once. In
       the message model no key past the root holds it, so it is freed while
       a key accepted before the commit point has yet to sample it. In the
       pipeline model the key accepted in T - 1 samples it in T + 1 and finds
       it DRAINING. There the drain still waits for that key, because D = 2
       and the key at the root is counted. With the root moved to stage 3
       and the check on sampled regions switched off, the drain completes in
       T + 1 and a row lands in the region in T + 3 while the key accepted in
       T - 1 reads it.
     - The region turns DRAINING at T + D and records the new epoch.
   * - Pending count from the register only (``pipeline-pending-registered``)
     - A descriptor for region 0 is written. In T an image address for
       region 0 is accepted in the same cycle as the commit, which sees no
       pending row and makes region 0 ACTIVE. The row lands in T + 1 in an
       ACTIVE region.
     - The pending count includes an address handshake of the current cycle.
   * - Default action written live (``pipeline-default-direct``)
     - A key accepted in cycle 0 samples in cycle 2 a default action written
       in cycle 1.
     - The default action is staged and installed by the next commit.

The pipeline model also showed how wide the epoch must be. With the last read
moved to stage 5 and the epoch left at two bits (``pipeline-last-five``), the
order check fails. A key samples epoch 0 in cycle 2, commits at cycles 1 and 3
reach the root in cycles 3 and 5, and a key sampling epoch 2 in cycle 5 meets
the first key still at stage 5. Two bits cannot order epochs two apart.
Commits reach the root at most every D cycles, so keys between the root and
the last read differ by at most (last read stage - root stage) / D epochs,
rounded up. The epoch range must exceed twice that. The design's 32 stages and D = 2 give 16, well inside
the 8-bit epoch. The model keeps the last read at stage 4, where two bits are
enough.

Two runs were made by hand with the model edited and are not repeated by the
Makefile: the root at stage 3 in the drain row above, and the following one.
With the hold removed for every write but the descriptor write, no property
of the pipeline model failed (1,006,848 states). The only error reported was
the cover point for a descriptor write right after the hold, which that run
forbids. Because D = 2, the apply is made in T + 1, and it reads the spill
shadow bits and the staged default action before a write
in that same cycle can change them. Only the descriptor write needs the hold,
since the select bit that picks its bank flips at the end of T + 1. The hold
is kept for every write, which is one rule and stays correct for any D.

Directed cases
~~~~~~~~~~~~~~

Every counterexample above is also a directed case in the update engine's unit
bench (``dv/unit/update/test_update_races.py``), run by
``make test-update_races_small`` and ``make test-update_races_wide``. Each
case drives the collision in the cycle that the counterexample needs and fails
if the collision did not happen there. Where the design's own latencies decide
that cycle (an address handshake due in a commit point's cycle is taken one
cycle later, for example), the case searches the stimulus offsets, one run
from reset each, until it finds the collision, and fails if none gives it. The
outcome is checked against the bench's protocol model in every cycle and
against the specification's rule named in the table. The unit bench sees the
root and the control port only through the commit, descriptor query and drain
ports of ``sk_update``, so a rule that those units keep is checked there only
as far as it reaches ``sk_update``, and otherwise by the top-level test named.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Directed case
     - Collision driven
     - Outcome required
     - Top-level test
   * - ``pipeline-pending-registered``
     - ``row_accepted_in_commit_evaluation``
     - An image address handshake for the named region in the commit's
       evaluation cycle (T - 1), with the row landing as early as it can,
       which is after T. Then the first handshake from T on, and a handshake
       some cycles earlier whose row is held back past the evaluation.
     - ROWS_PENDING and the row written. Then SLVERR with the commit taken.
       Then ROWS_PENDING.
     - ``top_image_commit_race``, ``top_commit_refusals``
   * - ``messages-no-retiring``, ``pipeline-no-retiring``
     - ``retired_region_write_held``
     - A write to the region that the commit retires, taken in T - 1, and
       writes presented early enough to be taken in T or in T + 1 on a quiet
       port.
     - SLVERR in T - 1. Otherwise the address is held through T + 1 and until
       the region reads FREE, no later than T + 35, and is then written.
     - ``top_retired_region_write``
   * - ``messages-drain-at-commit``, ``pipeline-drain-at-commit``
     - ``retired_region_drains_after_old_keys``
     - Keys accepted only in T - 2, T - 1, T and T + 1, and runs with a key
       in T - 1 alone and with no key. The key of T - 1 samples the old epoch
       and the retired region in T + 1.
     - The region reads FREE no earlier than T + 3, not before the keys
       accepted before T have passed their last read, and no later than
       T + 35. No region is FREE while a key that sampled it is between the
       root stage and its last read.
     - ``top_last_free_region``, the reclaim proof
   * - ``messages-no-hold``, ``pipeline-hold-one``
     - ``second_commit_at_hold_limit``
     - After a commit at T, a descriptor write in T + 2, the first cycle the
       control port may act, and the next commit in T + 3. A write to the
       region that the first commit installed, presented for the cycle after
       the second commit point.
     - The second commit retires the region that the first installed. Each
       apply comes one cycle after its point, both retired regions are FREE
       within 35 cycles of their points, and the held writes are then
       written. The hold itself is kept by the control port.
     - ``top_commit_then_write``, ``top_commit_then_disarm``
   * - ``pipeline-default-direct``
     - ``commit_apply_at_root_stage``
     - A commit of the spill flag alone, which installs the default action,
       then tree commits with the drain port's root epoch held at the old
       value until T + 2 and until T + 7.
     - The apply comes exactly one cycle after the point and the epoch steps
       by one. The retired region records the new epoch, stays DRAINING while
       the root shows the old epoch and reads FREE in the cycle after the
       root moves. The staged default action is installed by the root.
     - ``top_default_action_window``, ``top_default_action_commit``
   * - ``pipeline-last-five``
     - ``epoch_wrap_with_old_key``
     - A region retired with epoch 0xFE while keys of epoch 0xFD are in flight
       and commits, one every five cycles, take the root epoch through 0xFF
       to 0.
     - The region stays DRAINING across the wrap while those keys read it and
       reads FREE no later than T + 35.
     - None. No top-level test wraps the epoch.
   * - Decision 3, the cover point of a held write released in the cycle of
       a commit naming its region
     - ``held_write_released_as_region_frees`` (``make
       test-update_held_release``)
     - A commit naming a DRAINING region, evaluated in the first cycle in
       which the region reads FREE, while a write to that region is held.
     - The write is written and the commit refused with ROWS_PENDING. The
       update engine takes a held write one cycle after its region first
       reads FREE, so the held address counts as a pending row for commits
       from that first FREE cycle until its handshake.
     - None for the collision. ``top_last_free_region`` and
       ``top_image_commit_race`` release held writes without a commit.

Cases
~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - A disarm of an active spill entry or a descriptor write in T + 1
     - Handled by the hold. Both execute in T + 2 at the earliest and act on
       the next version. Without the hold the descriptor write corrupts the
       version being installed, and the disarm is harmless only while D = 2.
   * - An image address for the just-retired region in T + 1
     - Held, because the region is RETIRING. It is accepted in the first
       cycle its region reads FREE, at T + 35 in the design at the latest.
   * - A second update to the same tree with two regions
     - The image write to the retired region is held until it drains and then
       accepted. A commit naming it before then is refused (REGION_BUSY), and
       the next one succeeds. Both models reach the reuse of a drained region.
   * - The default action switched by a commit
     - The staged default action is installed with the rest of the version at
       T + D and sampled with the key at the root.

Decisions
---------

These rules were settled while writing the models.

#. Every check in cycle c reads the region table, descriptor banks, select,
   armed and spill bits as registered at the start of c. The one exception is
   the pending-row check of a commit, which also counts an image address
   handshake of cycle T.
#. In the models an image address handshake in cycle T to the region that the
   commit at T retires is refused, because the region is still ACTIVE in T,
   and it is held from T + 1. The design evaluates a commit one cycle before
   its commit point and registers the new region states at the end of that
   cycle, so in cycle T the new region already refuses writes and the retired
   one already holds them. Its pending-row check counts a handshake in the
   evaluation cycle, which is the last cycle in which the new region accepts
   one. The models' rule is the weaker of the two and its properties hold for
   both.
#. A held image write is checked again in every cycle and accepted in the
   first cycle in which its region reads FREE. A commit naming that region in
   the same cycle is refused with ROWS_PENDING.
#. A row lands no earlier than the cycle after its address handshake.
#. The apply of a commit at T is made at the end of T + D - 1. It flips the
   masked select bits, sets the active bit of each entry owned by the
   profile to its shadow bit when the spill flag is set, copies the staged
   default action, increments the epoch, and turns RETIRING regions and
   newly inactive spill entries DRAINING with the new epoch.
#. The control port executes no write in T + 1 to T + D - 1. Commits are
   therefore at least D cycles apart.
#. Only a descriptor write chooses its bank, by the select bit as registered
   in the cycle of the write.
#. The free check in cycle c covers every key from the root stage to the last
   read stage in c. A region freed in c reads FREE from c + 1. Leaving out the
   root stage gives the same result, because the key there carries the root
   epoch, which is never older than the epoch of a DRAINING region.
#. A region retired at T reads FREE no later than T + last read stage + 1,
   whatever the traffic, and a held write to it waits no longer.
#. The epoch range must exceed twice the number of commits that can reach the
   root while one key moves from the root to its last read.
#. A commit may name the region that its tree already uses. The region stays
   ACTIVE, is not retired and needs no pending-row check.
#. A commit with an empty tree mask and a clear spill flag is refused.
#. A descriptor write never checks its region. The commit does.
#. A commit naming a region that is not FREE is refused and does not wait.
   The host waits by writing the image first, whose writes are held until the
   region drains.
#. The default action is staged and installed only by an accepted commit of
   its profile, whatever the commit's mask.

Running
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Action
   * - ``all`` (default)
     - ``check`` and ``variants``, three to five minutes with four threads.
   * - ``check``
     - Both models with the rules as decided.
   * - ``variants``
     - Each relaxed rule, expecting its counterexample.
   * - ``clean``
     - Removes ``build/model/``.

``THREADS``, ``TIMEOUT`` (seconds), ``MODEL_BUILD``, ``RUMUR`` and ``CC`` can
be set on the command line. The verifier's output for every run, with the trace of any error, is
left in ``build/model/<target>.log``.
