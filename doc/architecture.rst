Steinkjer-ACL microarchitecture
===============================

The block is one pipeline that never stalls. A key accepted in cycle 0 moves
one stage per cycle and its result is pushed into the result queue at the end
of stage 37, so it leaves in cycle 38 when the result port is ready. Rule
memories are read only by keys at fixed stages. Every other cycle of a memory
is a maintenance slot, used by the initialization sweep, image writes and the
scrubber.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
   * - ``sk_ingress``
     - Key port, slot counter, admission credits, input register and
       normalization (IPv4 mapping, profile range check).
   * - ``sk_root``
     - Descriptor banks, select bits, armed bits, default and fail actions,
       root epoch. Samples all of them with the key at stage 2.
   * - ``sk_keyline``
     - Shared key delay line from stage 3 to stage 37, tapped by every tree,
       the spill bank and the merge. Reports the oldest epoch in flight.
   * - ``sk_tree``
     - One tree pipeline: two ``sk_cut`` levels, six ``sk_split`` levels and
       ``sk_leaf``.
   * - ``sk_spill``
     - Spill bank: entries in flops, eight compared per level, shadow and
       active bits, drain tracking.
   * - ``sk_merge``
     - Best of the trees and the spill bank, action read, result format.
   * - ``sk_resq``
     - 40-entry result queue with its output register.
   * - ``sk_update``
     - Image port and burst checks (``sk_img_write``), write data and row
       assembly (``sk_img_data``), region table, bounds checks and epoch
       reclaim (``sk_region_table``), commits (``sk_commit``) and the
       maintenance arbiters (``sk_mnt_arb``).
   * - ``sk_csr``
     - AXI4-Lite slave and registers, with the write channel and decode in
       ``sk_csr_write``, the read channel and register mux in
       ``sk_csr_read`` and the event counters in ``sk_csr_counters``.
   * - ``sk_ecc``
     - Error injection control, the scrubber and rewrite engine
       (``sk_scrub``), error report arbitration, ``CORR_LAST`` and the
       uncorrectable-error log (``sk_ecc_log``).
   * - ``sk_stats``
     - Per-rule packet and byte counters with read-modify-write
       forwarding, saturation and snapshot-and-clear.
   * - ``sk_ecc_mem``
     - One ECC-protected memory: RAM wrapper, SECDED encoder and decoder,
       key port, maintenance port, error injection, initialization sweep.
   * - ``sk_ram_1rw``, ``sk_ram_1r1w``
     - RAM wrappers that tile large arrays onto ASAP7 macros.

Pipeline
--------

Stage ``s`` is cycle ``s`` after the key's handshake. The register that holds
the key during stage ``s`` is ``line[s]``.

.. list-table::
   :header-rows: 1

   * - Stages
     - Unit
     - Work
   * - 0
     - ``sk_ingress``
     - Handshake, key into the input register.
   * - 1
     - ``sk_ingress``
     - IPv4 mapping, profile check.
   * - 2
     - ``sk_root``
     - Root sample: descriptors, spill eligibility, epoch, default and fail
       actions.
   * - 3 to 5, 6 to 8
     - ``sk_cut``
     - Cut levels 0 and 1: address, read and correct, decode.
   * - 9 to 26
     - ``sk_split``
     - Split levels 0 to 5, three stages each: address, read and correct,
       compare and child select.
   * - 27 to 31
     - ``sk_leaf``
     - Column rows, read and correct, match eight slots, best of eight in
       two stages.
   * - 3 to 18
     - ``sk_spill``
     - Eight levels of eight entries, two stages each, with a running best.
   * - 32, 33
     - ``sk_merge``
     - Best of the trees and the spill result.
   * - 34 to 36
     - ``sk_merge``
     - Action address, read and correct, word select.
   * - 37
     - ``sk_merge``
     - Result format, push into the result queue.

A level reads its memory only when the key's pointer names that level. The key
and its pointer otherwise pass through three registers, and the memory's cycle
goes to maintenance.

The root-visible state changes at the end of the cycle after the commit point,
so a key accepted in the commit point's cycle, which samples the root two
cycles later, sees the new version. The control slave holds every write after
a commit until that change has happened.

Memories
--------

Every rule memory is an ``sk_ecc_mem``: the RAM, a SECDED encoder on the write
path, a decoder on the read path, and an arbiter that grants the maintenance
port only in cycles in which the key pipeline does not read. Maintenance reads
return two cycles after their grant.

A maintenance request is registered in the memory's own stage in the first
cycle it is shown, together with its encoded row and its decoded tile row
enables, and is granted only from that stage. The macro pins therefore see
flops and the key-read select, never the arbitration of the update engine.
A request is never granted in the cycle it first appears, and the stage is
empty in the cycle after a grant, so a memory grants at most every other
cycle. Free slots at full load are eight cycles apart, so this costs no slot
there.

The grant also does not wait for the key pipeline's read enable, which
arrives late in the address stage. Every memory is told one cycle ahead
whether a key will read it and registers that, and the grant is taken from
the register. Each level decodes its next read from the valid and bad-key bits
of the stage before its address stage and from the pointer that the level
above is about to register. Cut 0 takes the descriptor that the root is about
to sample, and the action memory takes the input of its read-enable flop. For
the cut, split and action memories the decode is exact, so maintenance gets
every cycle in which no key reads the memory.

The leaf columns decode only the level, not the leaf's first slot and count,
because that decode would follow the split compare of the level above within
the same cycle. A key that reads a leaf therefore holds off maintenance on
every column, including columns outside its leaf. Slots left empty by
admission carry no key, so every column still has a free cycle in every
eight at full load. Assertions in ``sk_ecc_mem`` and in each level check that
every key read was announced and every announced level read takes place.

The maintenance port of each memory is driven by ``sk_update``. It holds one
image row per memory, assembled in place from the beats, and presents it ahead
of scrub reads and rewrites. A scrub request that the memory has already seen
keeps the port until it is granted, because the memory's request stage must
match the request shown to it. A request is held until granted. At full
admitted load every memory has at least one free cycle in every eight.

Arrays of at most 4,096 bits are built from flops. Larger ones are tiled onto
the ASAP7 one-port ``fakeram7`` macros (rule memories) and the 1R1W
``fakeregfile`` macros (statistics). The wrappers choose the macro shape with
the fewest tiles and, among those, the fewest macro bits. Each tile row has its
own enable. The default configuration is tiled as follows:

.. list-table::
   :header-rows: 1

   * - Memory
     - Instances
     - Rows x bits
     - Macro
     - Tile rows x columns
   * - Cut 0
     - 4
     - 8,192 x 53
     - ``fakeram7_2048x39``
     - 4 x 2
   * - Cut 1
     - 4
     - 16,384 x 53
     - ``fakeram7_2048x39``
     - 8 x 2
   * - Split 0 to 5
     - 24
     - 1,024 x 493
     - ``fakeram7_256x256``
     - 4 x 2
   * - Leaf column
     - 32
     - 2,048 x 510
     - ``fakeram7_2048x39``
     - 1 x 14
   * - Action
     - 1
     - 16,384 x 144
     - ``fakeram7_2048x39``
     - 8 x 4
   * - Statistics
     - 1
     - 32,768 x 74
     - ``fakeregfile_128x64``
     - 256 x 2

That is 1,280 macros. The widths are the stored codewords (an action row holds
four), and the depths follow the formulas of the interface specification.

Update engine
-------------

Image bursts are checked at the address handshake against the region table,
assembled into rows and queued for their memories. The B response waits for
the last row of its burst to land. Each region counts its rows accepted and not
yet written, including a handshake in the current cycle, so a commit evaluated
in that cycle sees them.

A commit is evaluated in one cycle from the profile's descriptor states and the
region table. At the commit point the new regions go ACTIVE and the old ones
RETIRING, and one cycle later ``sk_root`` and ``sk_spill`` load the new
root-visible state. At the second cycle the retired regions become DRAINING
and record the new epoch. A DRAINING region becomes FREE when the root epoch
has reached its epoch and no key between stage 3 and stage 34 carries an older
one.
