Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who read only the requirements and the plan. A second reading of the plan
added cases 10 to 13. Each row gives the failing case, its severity, the fix
and the test or run that covers it. A test marked "not yet written" does not
exist yet and is listed in the README's known issues.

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
     - ``test_commit_point`` (keys at T-2, T-1, T, T+1), the root-sample
       assertion in ``sk_root``, the pipeline protocol model.
   * - 2
     - A spill rule written through the image port waits behind a long image
       burst or a held write and misses its 64-cycle budget.
     - high
     - Spill entries are staged in control registers and loaded by one
       command into a FREE entry. The image port carries memory rows only.
     - ``test_spill_live`` (not yet written).
   * - 3
     - An image row accepted in the cycle a commit is evaluated lands in the
       region the commit has just made ACTIVE. A held write released as its
       region turns FREE, and a descriptor write racing a commit, do the
       same.
     - high
     - Pending-row counts include an address handshake in the evaluation
       cycle. Descriptors, bounds and spill loads use the in-order control
       port. A landing row is asserted to be in a FREE region.
     - ``test_image_commit_race`` and the landing assertion in
       ``sk_update``, the message protocol model.
   * - 4
     - Bounds of a FREE region are moved over rows that an ACTIVE region
       uses, or two pipelines claim one range of the shared action memory.
     - high
     - A bounds write that overlaps another region's range in the same
       memory is refused, and action ranges are checked across every
       pipeline.
     - ``sk_update`` unit test of overlapping bounds; ``test_bounds_overlap``
       at the top level (not yet written).
   * - 5
     - With one leaf per row, partly filled leaves need more rows than exist,
       and small configurations have no room for a shadow tree.
     - medium
     - Leaves are packed at slot granularity (first slot and count), and
       every column has its own row address, so a leaf reads row r or r + 1.
     - ``sk_leaf`` unit test of leaves that cross a row; full-capacity
       builder test (not yet written).
   * - 6
     - A persistent single-bit error in a hot row fills the error log, and a
       later double-bit error loses its address.
     - medium
     - Uncorrectable errors have their own 8-entry log. Corrected errors are
       counted, the last address is kept with repeats suppressed, and the row
       is repaired. Uncorrectable reports win arbitration.
     - ``test_ecc_hot_row`` (not yet written; the ECC unit is not built).
   * - 7
     - With 64 credits, long result back-pressure leaves so many results
       queued that later keys leave well after L.
     - medium
     - A key is admitted only while keys in flight plus results queued are at
       most L - 2, and the result queue holds 40.
     - ``test_backpressure``.
   * - 8
     - Spill pending checks and ownership per bank let one profile's pending
       load refuse another's commit, and a stale shadow bit revives an entry
       freed by its old owner.
     - medium
     - A load writes contents, owner and shadow bit at once and only into a
       FREE entry. Commits act only on entries owned by their profile.
     - ``sk_spill`` unit test; ``test_spill_two_profiles`` (not yet written).
   * - 9
     - The statistics read-modify-write was thought to need a second port
       that ASAP7 lacks.
     - none
     - ASAP7 has 1R1W register-file tiles, and the statistics memory uses
       them.
     - ``test_stats_back_to_back`` and the forwarding proof (not yet
       written; the statistics unit is not built).
   * - 10
     - A disarm or a descriptor write executed the cycle after a commit
       point changes the version that the commit is still installing, or
       overwrites the bank that is about to go live.
     - high
     - The control port executes no write until the commit has reached the
       root stage. The commit's spill bits, select values and default action
       are captured at the commit point, and descriptor writes choose their
       bank from the select value as of the last commit point.
     - ``test_commit_then_write`` (not yet written), the pipeline protocol
       model.
   * - 11
     - A spill patch with the same priority and rule ID as a tree rule ties
       with it, and the winner is undefined.
     - medium
     - A spill entry wins over a tree rule with equal priority and rule ID.
       The merge and the reference model both apply this.
     - ``sk_merge`` unit test; ``test_spill_patch`` (not yet written).
   * - 12
     - The default action is outside the commit, so keys accepted around a
       change of policy get a default from another version.
     - high
     - Each profile has a staged and a current default action. A commit of
       the profile makes the staged one current, and the value is sampled
       with the key at the root stage.
     - ``test_default_action_commit`` (not yet written), the pipeline
       protocol model.
   * - 13
     - An image write to the region just retired, presented in the cycle
       after the commit point, is refused instead of held.
     - medium
     - A retired region is treated as DRAINING from the commit point, and
       its drain starts two cycles later.
     - ``sk_update`` unit test; ``test_image_commit_race``.

Not adopted: a check of every level's read address against the key's region
bounds. A malformed image can only misroute its own keys, and it cannot write
a region that a key holds.
