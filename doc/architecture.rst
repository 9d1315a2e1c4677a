Steinkjer-ACL microarchitecture
===============================

The block is one pipeline that never stalls. A key accepted in cycle 0 moves
one stage per cycle and its result is pushed into the result queue at the end
of stage 39, so it leaves in cycle 40 when the result port is ready. Rule
memories are read only by keys at fixed stages. Every other cycle of a memory
is a free cycle, used by the initialization sweep, image writes and the
scrubber. Image rows and scrub reads reach the memories over one registered
maintenance bus, and each memory reports back over a four-bit status return.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
   * - ``sk_ingress``
     - Key port, TKEEP decode, slot counter, admission credits per beat and
       the input register of every lane.
   * - ``sk_lane``
     - One lookup lane: normalization (``sk_normalize``, IPv4 mapping and
       profile and TKEEP checks), the lane's key line, its tree pipelines and
       its merge. Instanced ``LANES`` times.
   * - ``sk_root``
     - Descriptor banks, select bits, armed bits, default and fail actions,
       route descriptors, route selects, default and fail next hops, root
       epoch. Samples all of them with the key at stage 2. The banks of the
       trees and those of the route tables are two instances of
       ``sk_desc_bank``.
   * - ``sk_keyline``
     - Key delay line of one lane from stage 3 to stage 39, tapped by every
       tree and the merge of the lane. Reports the oldest epoch in flight.
   * - ``sk_tree``
     - One tree pipeline: two ``sk_cut`` levels, six ``sk_split`` levels and
       ``sk_leaf``, with the maintenance bus registers and the status return
       of its memories. A cut or split level holds its memory, read and
       decode stages and next pointer in ``sk_tree_level`` and adds its own
       row address and child select.
   * - ``sk_spill``
     - Spill bank: entries in flops, eight compared per level, shadow and
       active bits, drain tracking.
   * - ``sk_merge``
     - Best of the trees and the spill bank, route winner, action read,
       meter request and class, result and route result format, the meter's
       answer, and the bus registers and status register of the action memory.
   * - ``sk_meter``
     - Meters of every lane. Forwarding records, repair entry rows, results
       and write-back, with the issue of repairs, commands and sweep steps
       (``sk_meter_issue``), the banks with their ECC and tag select
       (``sk_meter_mem``), the profile settings, clocks and select
       (``sk_meter_profiles``) and the meter loop (``sk_meter_loop``).
   * - ``sk_resq``
     - 42-entry result queue of result beats (result, route result, meter
       result and a keep bit for each lane) with its output register.
   * - ``sk_update``
     - Image port, burst checks and burst counts (``sk_img_write``), row
       assembly (``sk_img_data``), region table, bounds checks and epoch
       reclaim (``sk_region_table``), commits (``sk_commit``) and the
       maintenance head (``sk_mnt_head``).
   * - ``sk_csr``
     - AXI4-Lite slave and registers, with the write channel and decode in
       ``sk_csr_write``, the read channel and register mux in
       ``sk_csr_read``, the meter registers in ``sk_csr_meter`` and the event
       counters in ``sk_csr_counters``.
   * - ``sk_ecc``
     - Error injection control, scrub rounds, the repair queue and the scrub
       credits (``sk_scrub``), error report arbitration, ``CORR_LAST`` and
       the uncorrectable-error log (``sk_ecc_log``).
   * - ``sk_stats``
     - Per-rule packet and byte counters with read-modify-write
       forwarding, saturation and snapshot-and-clear.
   * - ``sk_ecc_mem``
     - One ECC-protected memory: RAM wrapper, SECDED encoder and decoder,
       key port, maintenance slot (image entry, scrub entry, status
       register), error injection, initialization sweep.
   * - ``sk_mnt_join``
     - Join of the status returns of a memory's copies in two lanes into one
       status per memory. Wires with one lane.
   * - ``sk_ram_1rw``, ``sk_ram_1r1w``
     - RAM wrappers that tile large arrays onto ASAP7 macros. Both read a
       tile row through ``sk_ram_mux``.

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
     - ``sk_normalize``
     - IPv4 mapping, profile and TKEEP check.
   * - 2
     - ``sk_root``
     - Root sample: descriptors, the route table of the last pipeline,
       spill eligibility, epoch, default and fail actions and next hops.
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
     - Best of the trees and the spill result, route winner.
   * - 34 to 36
     - ``sk_merge``
     - Action address, read and correct, word select. The winner goes to
       the meter at 34 and its corrected class at 36.
   * - 36 to 38
     - ``sk_merge``
     - Result format at 36, held in two more registers while ``sk_meter``
       selects the profile and applies the key.
   * - 39
     - ``sk_merge``
     - The meter's color, red drop or failed row, push into the result
       queue.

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
path, a decoder on the read path, and a maintenance slot that writes image
rows and makes scrub reads and write-backs in the cycles in which no key reads
the memory. The slot is described with the maintenance network below.

A free cycle does not wait for the key pipeline's read enable, which arrives
late in the address stage. Every memory is told one cycle ahead whether a key
will read it and registers that, and a cycle is free when initialization is
done and that register is clear. Each level decodes its next read from the
valid and bad-key bits of the stage before its address stage and from the
pointer that the level above is about to register. Cut 0 takes a bit from the
root for the descriptor that the root is about to sample (see Route lookup),
and the action memory takes the input of its read-enable flop. For the cut, split and action memories the decode is exact,
so maintenance gets every cycle in which no key reads the memory.

The same announcement lets the memory decide its maintenance access one cycle
ahead. The initialization sweep, image writes, scrub reads and write-backs
reach the RAM from flops loaded in the cycle before (enable, write enable and
row address), and only a key read passes through gates in its own cycle, into
a multiplexer in front of each group of tiles. These flops hold the access
that maintenance would make in a free cycle, and the registered announcement
takes it away at the macros, so the late announcement reaches no flop but its
own. The row of the next access is
chosen without the scrub outcome that is decoded in the same cycle, because an
entry whose turn is due can only be waiting for a read or a write-back.

The leaf columns decode only the level, not the leaf's first slot and count,
because that decode would follow the split compare of the level above within
the same cycle. A key that reads a leaf therefore holds off maintenance on
every column, including columns outside its leaf. Slots left empty by
admission carry no key, so every column still has a free cycle in every
eight at full load. Assertions in ``sk_ecc_mem`` and in each level check that
every key read was announced and every announced level read takes place.

Arrays of at most 4,096 bits are built from flops. Larger ones are tiled onto
the ASAP7 one-port ``fakeram7`` macros (rule memories) and the 1R1W
``fakeregfile`` macros (statistics and meters). The wrappers choose the macro
shape with the fewest tiles and, among those, the fewest macro bits. The
controls of a tile row are split into groups of at most four tiles, and each
group has its own enable, write enable and tile address, so that no control
flop drives more than four macros. The groups of one row are copies, kept
apart in synthesis. The write data are shared by the tiles of a column. The
default configuration is tiled as follows:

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
   * - Meter
     - 1
     - 32,768 x 76
     - ``fakeregfile_128x64``
     - 256 x 2

That is 1,792 macros. The widths are the stored codewords (an action row holds
four), and the depths follow the formulas of the interface specification.

Maintenance network
-------------------

One maintenance head in ``sk_update`` sends every image row write and every
scrub read to the memories over one registered request bus. Each memory takes
the commands addressed to it into its own slot and reports each event on a
four-bit status return. The head sends at most one command per cycle. No
port of ``sk_update``, ``sk_ecc`` or ``sk_tree`` carries a row per memory.
``sk_update`` drives the 559-bit bus and receives 4 status bits from each of
the 65 memory positions, and ``sk_ecc`` receives the same status and sends
scrub commands to the head.

Memories are numbered by one memory ID, which is also their index in every
per-memory array of the network. Memory m of tree pipeline p has ID 16p + m,
with cut 0 and cut 1 at m = 0 and 1, split levels 0 to 5 at m = 2 to 7 and
leaf column c at m = 8 + c. The action memory has ID 64. Positions of
pipelines or leaf columns absent from a build get no command and report zero.

.. list-table:: Request bus (``mnt_cmd_t``)
   :header-rows: 1

   * - Field
     - Bits
     - Use
   * - ``valid``
     - 1
     - A command is on the bus in this cycle.
   * - ``scrub``
     - 1
     - Clear for an image row write, set for a scrub read.
   * - ``mem_id``
     - 7
     - Target memory.
   * - ``row``
     - 16
     - Target row.
   * - ``inj``
     - 22
     - Error injection on an image row write (a valid bit, a bit that asks
       for two flips instead of one, and two codeword bit positions).
   * - ``data``
     - 512
     - Row data in the memory's own layout, low bits used (cut 46, split
       483, leaf slot 500, action row of four packed 29-bit words 116).

.. list-table:: Status return (``mnt_status_t``, one per memory)
   :header-rows: 1

   * - Bit
     - Set for one cycle when
   * - ``landed``
     - The image entry was written to the RAM.
   * - ``scrub_corrected``
     - A scrub read's outcome is known and some word was corrected and none
       was uncorrectable.
   * - ``scrub_uncorrectable``
     - A scrub read's outcome is known and some word was uncorrectable.
   * - ``scrub_freed``
     - The scrub entry became empty: clean outcome, uncorrectable outcome,
       write-back written or write-back dropped.

Head and bus
~~~~~~~~~~~~

The head (``sk_mnt_head``) takes finished image rows from the row assembly
and scrub commands from ``sk_ecc``, both with valid and ready. It holds one
image credit for every memory present. An image row is sent only while its
memory's credit is held. Sending takes the credit, and the memory's landed
report gives it back. An image row goes first whenever its credit is held.
Otherwise a waiting scrub command is sent. The head does not credit scrub
commands, because ``sk_ecc`` holds one scrub credit per memory and offers a
command only for a memory whose credit it holds. A command therefore never
finds its entry full, and nothing is dropped or overwritten.

.. list-table:: Ports of ``sk_mnt_head``
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``i_row``, ``o_row_ready``
     - in, out
     - ``img_row_t``, 1
     - Finished image row with its memory ID, row and burst tag.
   * - ``i_scrub_cmd``, ``o_scrub_ready``
     - in, out
     - ``scrub_cmd_t``, 1
     - Scrub read or repair from ``sk_ecc``.
   * - ``i_inj_arm``, ``o_inj_taken``
     - in, out
     - ``inj_arm_t``, 1
     - Armed injection. ``o_inj_taken`` pulses when the marks leave with an
       image row to the armed memory.
   * - ``o_mnt_cmd``
     - out
     - ``mnt_cmd_t``
     - The request bus, from a register.
   * - ``i_mnt_status``
     - in
     - ``mnt_status_t`` x 65
     - Status return of every memory position.
   * - ``o_landed_count``
     - out
     - 4 bits x 8
     - Rows of each burst tag counted landed, registered.
   * - ``o_busy``
     - out
     - 1
     - Rows sent and not yet counted, which keep the update engine from
       reporting idle.

The bus leaves the head's command register. ``sk_tree`` registers the
commands addressed to its pipeline at its entry, then once more in one of two
copies, one for cut 0 to split 2 and one for split 3 to the leaf columns, so
layout can place each copy near its memories. ``sk_merge`` registers the
commands for the action memory twice. The valid bits of these registers are
reset, and their data is loaded only with a valid command. Every memory sees a
command at its slot input two cycles after the head register, and every
memory's status reaches ``sk_update`` and ``sk_ecc`` two cycles after the
event, through its own status register and one more in ``sk_tree`` or
``sk_merge``.

The head registers the landed bits on input. A credit is usable in the cycle
in which that register shows the report. The head keeps the burst tag of the
row in flight to each memory, and it counts the registered reports of each of
the eight burst tags into a registered count (``o_landed_count``). No path
runs from a status input to the counts or from one memory's grant to
another's credit in one cycle.

Memory slot
~~~~~~~~~~~

Each slot holds one image entry and one scrub entry beside its RAM. An image
command is encoded between the bus and the entry, so the check bits are
computed once, on the write path, and the injection marks are kept with the
entry. A scrub command loads only its row.

In a free cycle the image entry is written first. The scrub entry is served
when the image entry is empty, or when it has waited while 15 consecutive
image writes were made (``SCRUB_TURN``). The count restarts whenever the scrub
entry is served or is not waiting. A scrub read's outcome is decoded in the
next cycle. A clean or uncorrectable outcome frees the entry, and nothing is
written back after an uncorrectable one. A corrected outcome keeps the whole
corrected row in the entry, with the action row's clean words as read, and
writes it back in a later free cycle. The write-back is dropped if an image
row is written to the same row in any cycle after the scrub read, including
the cycle in which the outcome is decoded. Error injection flips the marked
codeword bits of an image row as it is written, so a scrub write-back never
carries an injection. The initialization sweep stays local to the memory and
uses every cycle, and commands wait in their entries until it ends.

Timing
~~~~~~

The latencies below are fixed and the same for every memory. A command in the
head register in cycle h is written in cycle w, the first free cycle of its
memory from h + 3 on.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - h
     - Command in the head register (the bus)
   * - h + 1
     - Entry register of the tree pipeline or of the action memory
   * - h + 2
     - Second register, at the slot input
   * - h + 3
     - Entry valid in the slot
   * - w
     - Row written in a free cycle
   * - w + 1
     - Status register of the memory
   * - w + 2
     - Status register of the pipeline, at the inputs of ``sk_update`` and
       ``sk_ecc``
   * - w + 3
     - Landed report registered in the head, credit usable, next row to the
       memory loaded into the head register
   * - w + 4
     - Landed count of the burst registered
   * - w + 5
     - Burst count and region pending view updated
   * - w + 6
     - B response offered at the earliest, if this was the burst's last row
   * - w + 7
     - Next row to the same memory valid in its slot

Rate
~~~~

At full admitted load each memory has at least one free cycle in every eight,
because slot 7 never admits a key. The credit loop spans 8 cycles, from a write
in w to the next row valid in the slot in w + 7, so the next row is ready one
cycle before the next free cycle at w + 8, and a burst to one memory lands one
row in every free cycle of that memory. Under lighter load the loop limits a
memory to one image row in every 7 cycles. While a scrub entry waits, it takes
one free cycle after every 15 image writes, so an image stream to its memory
keeps at least 15 of every 16 free cycles. The tests ``top_image_rate`` and
``top_scrub_turn`` measure these rates, and the protocol models check the order
of events at the counts and in the slot.

Row assembly needs only the row being assembled and one finished row, because
the W channel carries one burst at a time. It drops WREADY when a beat would
finish a row while the finished-row register is still full, even in the cycle
in which the head takes that row, which keeps the head's credit lookup off the
WREADY path. Such a beat waits one cycle. A burst to one memory is limited far
more by that memory's free cycles, so the wait costs no rate at full load.

Scrubbing
~~~~~~~~~

``sk_scrub`` in ``sk_ecc`` sends rounds of scrub reads. Round n sends one
command for row n mod D of every memory present, where D is that memory's
depth, and it ends in the cycle in which its last command is handed to the
head. Rounds start at most once per ``SCRUB_CONTROL`` interval, and
``SCRUB_PASSES`` counts the wraps of the deepest memory. A command is offered
only for a memory whose scrub credit is held, and the status bit
``scrub_freed`` returns the credit, so each memory has at most one scrub read
or repair outstanding. ``sk_scrub`` remembers the row it sent to each memory
and turns the corrected and uncorrectable bits into scrub error reports for
the log.

A key read's error report leaves its memory one cycle earlier than a scrub
read's status does, because the status register follows the decode. The tree
pipelines and the action read therefore register key reports once more on
the way out, so both kinds reach ``sk_ecc`` three cycles after their read.
Two reads of one memory are never in the same cycle, so a key report and a
scrub report of one memory never meet in the log's arbitration, and a repair
read of a hot row cannot cost a key report.

A corrected error on a key read that the log takes queues a repair in a
4-deep queue, which drops duplicates and, when full, leaves the row to the
rounds. A repair is a scrub command for that memory and row and goes ahead of
round commands. A scrub read's own corrected error is written back by the slot
and queues nothing.

Memory copies in two lanes
~~~~~~~~~~~~~~~~~~~~~~~~~~

With two lanes every rule memory has one copy in each lane, an
``sk_ecc_mem`` whose parameter ``LANE`` names its lane. The head sends each
command once, and the bus registers of each lane bring it to the memory's copy
in every lane with the latencies above. Each copy takes the command into its
own entries and serves it in its own free cycles, which differ between the
lanes because a walk can end early in one lane or a beat can carry one key.
Slot 7 frees every copy in the same cycle.

``sk_mnt_join`` makes one status per memory out of the status registers of
its copies (``mnt_joined_t``), and ``sk_update`` and ``sk_ecc`` see only that.
A row is landed once its last copy has written it. The copies of one memory
write their rows in the order the head sent them, so the join keeps, for each
copy, a count of rows written ahead of the join. A scrub read has finished
once every copy has made its first status event for the command, which is the
outcome of a corrected or uncorrectable read and the free of a clean one, and
the joined outcome carries one corrected bit and one uncorrectable bit per
copy. The scrub entry is freed once every copy has freed it. The join
registers its output, which adds one cycle to the status return. With one
lane the join is wires.

.. list-table:: Joined status (``mnt_joined_t``, one per memory)
   :header-rows: 1

   * - Field
     - Bits
     - Set for one cycle when
   * - ``landed``
     - 1
     - The last copy has written the oldest row in flight to the memory.
   * - ``scrub_corrected``
     - 1 per lane
     - Every copy has read the scrubbed row, and that copy's read corrected
       a word and found none uncorrectable.
   * - ``scrub_uncorrectable``
     - 1 per lane
     - Every copy has read the scrubbed row, and that copy's read found an
       uncorrectable word.
   * - ``scrub_freed``
     - 1
     - The last copy's scrub entry became empty.

Each copy's image entry holds ``IMAGE_DEPTH`` rows, 2 with two lanes and 1
with one, and writes the oldest first. The head holds as many image credits
per memory and keeps the burst tag of every row in flight to each memory.

The credit loop with two lanes is one cycle longer than with one, because of
the join register. A row written by its last copy in cycle w is seen by the
head in w + 4, the next row enters the head register in w + 5 and is valid in
every copy's entry in w + 8, so the loop spans 9 cycles. The pending counts
follow one cycle later than with one lane: the row is in the head's landed
count in w + 5, and B is offered in w + 7 at the earliest.

At full admitted load with full-depth walks in both lanes, slot 7 may be the
only cycle free in both copies, eight cycles apart. One row per entry would be
valid in the very cycle of the next such slot, with no margin, and would miss
it whenever the last copy had written the row in a free cycle of its own a few
cycles before. With two rows per entry the next row is already waiting in
every copy, so a burst to one memory lands one row in every cycle that is
free in all copies, except the scrub turns, and the rate would hold for a loop
of up to 17 cycles. A copy that is free more often than the other writes its
rows earlier, which the join waits for, and each copy holds at most
``IMAGE_DEPTH`` rows that the join has not yet reported.

Every copy reads a scrubbed row in its own free cycle and writes back its own
corrected codeword. Its write-back is dropped if an image row was written to
that copy's row after that copy's read, so each copy judges the drop by its
own writes. ``sk_scrub`` reports each copy's outcome with its lane, one copy
a cycle in lane order, so that the outcomes of both copies never meet in the
log's arbitration. The second report still takes part in the arbitration of
the next cycle with the other memories' reports.
``sk_ecc_log`` takes the key read reports of every lane. Within one memory an
uncorrectable report goes first, then key reads by lane, then the scrub
report, and across memories the rules above apply. ``CORR_LAST`` and every
``UE_LOG`` entry carry the lane of the copy, and a corrected error repeats
``CORR_LAST`` only with the same lane, memory and row. A corrected key read in
either lane queues a repair of its memory and row, which scrubs every copy.
The lane of ``INJECT`` travels with the armed marks and the bus command, and
only the copy of that lane flips the marked bits. Each copy runs its own
initialization sweep.

Update engine
-------------

Image bursts are checked at the address handshake against the region table
and the region bounds. Each accepted burst takes one of eight burst entries,
whose tag travels with its rows to the head, and the entry counts the rows of
the burst that have not yet been counted landed. The row assembly
(``sk_img_data``) takes the W beats of one burst at a time, in address order,
and hands each finished row to the head. Rows of a refused burst are never
sent. A row with a partial strobe is discarded, and its count is released in
the cycle of its last beat, as a landed report would release it. The burst
then ends with SLVERR.

Each cycle the head's landed counts are subtracted from the burst entries. A
row therefore stays pending from its address handshake until the end of the
cycle in which its report is in the head's count register (w + 4), whether it
is still in assembly, waiting for its credit, on the bus, in its slot or on
the status return. A region is pending while any of its burst entries has
rows left or while the burst whose address is being taken in the current cycle
names it. Commits and bounds writes read this view, so a commit or bounds
write evaluated in the cycle of an address handshake, or while a row is
anywhere in the network, is refused. The pending field of ``REGION_STATE``
reads the same burst entries. An
address held on a draining region also keeps that region pending for commits
from the cycle the region turns FREE until its handshake.

The pending view is built within the cycle that reads it, from flops alone.
The region of the address being checked is decoded to one-hot when the address
is taken, and whether each burst entry still has rows to land is kept in a
flop for each pipeline and group of 32 regions, loaded from the entry's next
count. A bounds write loads the bounds of its region from that region's own
state and pending bit. A commit reads the view only for the region that each
tree names. Every burst entry's region is compared with that region, and the
address being checked counts through the and of its one-hot region with the
commit's one-hot region, so no region is decoded and then selected on the way
to the commit's result.

The B response of a burst is offered, in address order, once all its beats
have been taken and its entry reads zero in the same registers that the
pending view reads. A COMMIT taken in any cycle after the B handshake
therefore never finds the burst's rows pending. The protocol models check
this rule and show that a B response offered when the last report reaches the
head lets such a commit be refused.

A commit is evaluated in one cycle from the profile's descriptor states and the
region table. The regions that the sampled states name, the new one and the
current one of each tree, are decoded to one-hot as the states are sampled, a
cycle before the evaluation, so the region's state, its pending bit and the
region table's activate and retire all select from flops. A route commit is
evaluated in the same way, with the route table's descriptor state standing
in for the last pipeline's tree of a profile. At the commit point the new regions go ACTIVE and the old ones
RETIRING, and one cycle later ``sk_root`` and ``sk_spill`` load the new
root-visible state. At the second cycle the retired regions become DRAINING
and record the new epoch. A DRAINING region becomes FREE when the root epoch
has reached its epoch and no key between stage 3 and stage 34 carries an older
one.

Route lookup
------------

Route tables add no memory and no stage. The last tree pipeline walks either
the key's profile tree or a route table, and the merge takes the route winner
from it, so the route lookup adds nothing to L and the admission rate is
unchanged.

``sk_root`` holds the route descriptors in two banks per table, with an
architectural select bit flipped at the commit point and a root select bit
flipped at the apply cycle, exactly like a tree's, and an armed bit. Each
profile has a staged and a current route select and default next hop, which
the profile's commit makes current at its apply cycle together with the
default action. The fail next hop has an architectural copy and a root copy
one cycle behind, like the fail action.

At the root sample the key's profile picks its current route select, and the
key's ``ipv4`` bit picks the IPv4 or IPv6 half of it. To keep this path as
short as the plain descriptor choice, every profile's table choice for each
family is held as a one-hot table mask in flops, loaded together with the
current route select, so behind the profile select the table choice is one
and-or over the visible route descriptors. The profile select itself is a
one-hot decode of the key's profile, and the descriptors are chosen by an
and-or over the profiles. The sampled descriptor replaces the profile's own descriptor for
pipeline ``TREES - 1`` when the profile routes, and it is marked invalid when
the key's family has no enabled table, so that pipeline reads nothing for the
key. The line carries a route bit, the default next hop and the fail next hop
from stage 3 on. The cut-0 memory announces its next read from one bit per
profile and per route table (visible descriptor valid and pointing at cut 0),
chosen in the same way, so no descriptor passes through the select on that
path.

``sk_commit`` evaluates a route commit against the table's descriptor state,
which ``sk_root`` presents in place of the last pipeline's state of the
profile, and against the region table of the last pipeline. A profile commit
also reads whether the profile's staged route select enables a table, for the
ROUTE_CONFLICT check, which comes after every other check. The commit point
and apply events carry a route bit and the table number, with profile, mask
and spill flag zero, so the spill bank and the profile state never act on a
route commit.

In ``sk_merge`` the last pipeline's hit is masked out of the rule winner for a
key whose line has the route bit, while its uncorrectable flag still counts.
The route winner (hit, rule ID and action index) is registered beside the rule
winner at stage 33 and carried in its own registers to the result stage, so
the action memory's read enable and address see no new logic. The result
stage forms the route result from the first case of the specification that
applies and counts route hits and misses. The result queue stores the 64
result bits, the 32 route bits and the 3 meter bits of every result, and
``o_res_tuser`` carries the route bits and the meter bits with zero above
them.

Meter interface of the merge
----------------------------

The merge sends ``sk_meter`` the winner's rule ID and the key's frame length
from registers at stage 34, for a key that has a tree or spill winner, is not
a bad key and saw no uncorrectable tree error. At stage 36 it sends the
metered bit and the class, taken at stage 35 from the corrected action word
or from a spill winner's own action. A key is metered when its request was
valid, its action word was not uncorrectable and its class is not 0.

At stage 39 a metered key takes the meter's answer from the registers of
``sk_meter``. The color goes to the meter bits of the result, red drop sets
the verdict to drop, and an uncorrectable meter row turns the result into the
fail result with the fail next hop and no route result, counted as an
uncorrectable result. The counter events and the statistics event leave one
register later, at stage 40, so that the meter's answer does not travel on to
``sk_csr`` and ``sk_stats`` in its own cycle. A key whose meter row failed is
no hit for the statistics.

The reports of the meter banks enter the arbitration of ``sk_ecc_log`` under
memory ID 0x48 + bank with lane bank mod 2 and their sweep bit as the scrub
flag. They queue no repair, because a metered key writes back the row that it
used and the meter sweep rewrites every bank row. An injection armed for a
meter bank is taken by ``sk_meter`` on its next write or reset command, and
either taker clears it.

Meters
------

``sk_meter`` holds the meters of every lane. Each lane sends it the winner's
rule ID and frame length at stage 34 and the metered bit and class at
stage 36, and takes the color, red drop and failed-row bits from its registers
at stage 39. A metered key reads its row, is applied to it in the loop stage
and writes the new row back. A cycle of stage 34 without a request in either
lane is a free slot, and it goes to a repair, a host command or a sweep step,
which take the same path. Slot a - k below is the slot k cycles ahead of the
slot of the key accepted in cycle a.

.. list-table:: Stages of ``sk_meter``
   :header-rows: 1

   * - Stage
     - Work
   * - 34
     - Request. The lanes' rule IDs, or in a free slot the row chosen by
       ``sk_meter_issue``, load the read flops of the banks.
   * - 35
     - Read. The banks are read. The sum of the lanes' frame lengths and the
       compare of their rule IDs are formed.
   * - 36
     - Correct. Every bank read is decoded and each lane's row is chosen by
       the tags. The class selects the profile. The repair entries and the
       records of slots a - 5 to a - 3 are compared.
   * - 37
     - Bounds. The loop's operands that do not depend on the row are formed.
       The record of slot a - 2 is compared, the loop output of slot a - 1 is
       selected, the lanes are paired and a sweep step decides whether it
       writes.
   * - 38
     - Loop. Colors and new rows, the row of a command or sweep step, failed
       reads and repair entry fills.
   * - 39
     - Result. Responses, error reports and the command response are
       registered. The update records drive the encoders and the write flops.
   * - 40
     - Write. The banks are written.

Forwarding
~~~~~~~~~~

Slot a reads the banks in cycle a + 35, when slot a - 5 writes them, so an
update is forwarded to the five slots behind it (``METER_WINDOW``). Each
writer keeps a record of its update (valid bit, row index, row and both tags)
at stage 39 and for two cycles after it. A slot takes the newest source that
holds its row, and of the two records of one slot it takes lane 1's, because
lane 1 follows lane 0 in key order. From oldest to newest the sources are the
corrected bank row, the repair entries and the records of slots a - 5, a - 4
and a - 3, all compared at stage 36, then the record of slot a - 2, compared
at stage 37, and the loop output of slot a - 1, selected at stage 37 by rule
ID alone.

The loop output of slot a - 1 goes into a flop per lane and writer, which is
zero unless the lane takes that row, and the newest other source into a flop
that is zero when the lane takes slot a - 1. The loop ORs these flops, so no
select stands in front of its adders.

Loop
~~~~

At stage 37 ``sk_meter_loop`` registers for each lane and bucket the clock V,
the test n <= B, V + n and V + B - n, the last through one carry-save row and
one adder. In the loop stage T <= V and T <= V + B - n are compares against
these registers and T + n is the only sum, so every result has one adder in
series after the row. The pass bits then choose the color and each new finish
value. A row of another class is taken as full, with T = V, and a failed key
writes the full row (class 0, T = 0).

With ``LANES = 2`` the lanes are paired when both are metered on one row.
Lane 1 then takes lane 0's row and forwarding select and never its own read,
lane 0 writes nothing, and lane 1 writes the row after both updates. For this,
stage 37 also registers V - n0, V + n0 + n1, V + B - n0 - n1 and n0 + n1 <= B,
from the sum formed at stage 35. Lane 1 works on the row that lane 0 read,
with one adder in series as well:

.. list-table:: Lane 1 of a pair, per bucket
   :header-rows: 1

   * - Lane 0
     - Lane 1 passes when
     - Lane 1's new finish
   * - Passed with T <= V or on a row of another class
     - n0 + n1 <= B
     - V + n0 + n1
   * - Passed with T > V
     - n1 <= B if T <= V - n0, otherwise T <= V + B - n0 - n1
     - V + n1 or T + n0 + n1
   * - Left the bucket unchanged
     - As alone
     - As alone
   * - Of another class than lane 1, or failed
     - n1 <= B
     - V + n1

Banks and tags
~~~~~~~~~~~~~~

``sk_meter_mem`` holds one 1R1W bank (memory ID 0x48) with ``LANES = 1`` and
four with ``LANES = 2``, bank b = 2w + r with memory ID 0x48 + b. Each writer
has one SECDED encoder and writes its two banks with the same codeword.

Writer w writes banks (w, 0) and (w, 1), and a key in lane r reads banks
(0, r) and (1, r). A repair, command or sweep step reads all four banks and,
when it writes, writes all four with tag 0. A reader takes writer 0's row when
the two tags are equal and writer 1's row otherwise. Writer 0 writes the tag
that it read in writer 1's row, and writer 1 writes the inverse of the tag
that it read in writer 0's row. A record carries both tags as its update
leaves them, so a forwarded row brings its tags. After reset every bank is
written with the zero codeword, which encodes the full row.

ECC and repair entries
~~~~~~~~~~~~~~~~~~~~~~

Every bank read is decoded at stage 36 and a corrected row is used. Errors are
reported only by a slot that used the bank row, not a forwarded one. A metered
key reports its reader's banks, and a sweep step or read command reports every
bank. A metered key that used the bank row fails when either of its reader's
banks is uncorrectable, and its update then leaves the full row. With
``LANES = 1`` that write repairs the bank.

With ``LANES = 2`` the failing key writes only its own writer's banks, so
``sk_meter_issue`` holds two repair entries (``METER_REPAIRS``). At the loop
stage a failing key takes the first free entry, lane 0 before lane 1, and an
entry whose repair is at stage 36 in that cycle counts as free. From the next
cycle the entry holds the row, and its row register takes every update of that
row from the stage-39 records, starting with the failing slot's. The entry is
forwarded at stage 36 below the records. It issues in the first free slot,
oldest first and ahead of commands and the sweep, at the earliest in the slot
of the key accepted five cycles after the failing key. The repair takes the
row as every update before it left it, from the entry or a newer record, and
writes it to all four banks with tag 0. The entry is held until its repair has
passed stage 36, and from then on the repair's own record forwards the row
until the write lands.

Commands and sweep
~~~~~~~~~~~~~~~~~~

``sk_meter_issue`` gives a free slot, once the banks are initialized, to a
waiting repair first. Otherwise a waiting command takes it when the sweep is
disabled or has taken a slot since the last command, and the sweep takes the
rest, so a waiting command gets at least every second slot that repairs leave.
One command is taken at a time and its response leaves stage 39 with the row.
A read command writes back the row it found, a write command the command's row
and a reset command the full row. A read command that used an uncorrectable
bank row writes and returns the full row and reports with the sweep flag.

A sweep step reads every bank of its row, the rows in ascending order. It
writes only when no forwarding source holds the row, because a forwarded row
is newer than the banks and its own update is still to land. A step that
writes gives every bank the same row with tag 0 and reports its errors with
the sweep flag. Its row is full when any bank is uncorrectable and otherwise
the corrected row, with each finish value of a class-k row (k not 0) set to
its clock when (V - T) mod 2^32 lies above 2^30 and below 2^31. V is profile
k's clock of that bucket for a key in the step's slot, taken from
``o_peak_clock`` or ``o_commit_clock`` at stage 37. The two finish values are
re-based apart, so a lagging peak finish never clears a committed debt. The
pass counter advances when the step of the last row leaves the loop stage,
written or not. At full load slot 7 leaves one free slot in eight and a
command takes at most every second one, so a pass takes at most 16 x ``RULES``
cycles plus one per repair, 524,288 at the default size.

Profiles and clocks
~~~~~~~~~~~~~~~~~~~

``sk_meter_profiles`` copies the staged settings of profiles 1 to 15 into
pending registers on an apply pulse in cycle s, whose B is offered in s + 1.
The current registers load them at the end of cycle s + 36, so keys accepted
from s + 1 on, which select their profile at stage 36, use the new settings.
``o_apply_ready`` stays low for 39 cycles after the pulse. Profile 0 has no
settings and its clocks read zero. At stage 36 the one-hot class selects the
clocks, bursts and red drop by an and-or, registered for stage 37.

Each 56-bit accumulator is split between bits 31 and 32. The low part (the 24
fraction bits and the clock's low byte) adds the rate every cycle, and its
carry out reaches the 24-bit high part a cycle later. In cycle c the low part
holds A(c - 36) and the high part A(c - 37). A registered copy of the low byte
gives V(c - 37) from flops on ``o_peak_clock`` and ``o_commit_clock``, which
the control registers and the sweep read. The select at stage 36 takes
V(c - 36), the high part plus the registered carry, through one increment.

The sums and compares of the loop and bounds stages, the sweep's lag test and
the low accumulator parts are built on ``prefix_add`` in ``sk_pkg``, a
Kogge-Stone carry tree of ``SUM_MAX_W`` = 64 bits whose unused upper bits fall
away in synthesis. It is used because synthesis maps the ``+`` operator to a
ripple chain. A compare x <= y modulo 2^32 is the top bit of y - x, and n <= B
the carry out of B - n. Only the high-part increment and the counters keep the
operator.

Memory size
~~~~~~~~~~~

A bank row holds the class and the two finish values (68 bits), the tag with
``LANES = 2`` and 8 check bits, a codeword of 76 or 77 bits. By the wrappers'
rule, ``fakeregfile_128x64`` needs 256 tile rows of 2 tiles (32,768 / 128
and 77 / 64 rounded up), 512 tiles a bank, against 1,024 for the 64 x 64
register file and 2,048 for the 32 x 46 one. The meter memory is 512 tiles
with ``LANES = 1`` and 2,048 with ``LANES = 2``.

Limits
~~~~~~

A failure that finds both repair entries held queues nothing. The key still
fails, and its slot's update reaches only one writer's banks, so a faulty bank
of the other writer keeps its error. A later key in the lane that reads it
fails and is logged again, and a key in the other lane can take the other
writer's older row, because the failing key's tag came from a row it could not
decode. This lasts until a command, a sweep step or a repaired failure writes
all four banks, and until then the unit's forwarding assertion skips the row.

Two keys per clock
------------------

Lookup lanes
~~~~~~~~~~~~

With ``LANES = 2`` the block has two lookup lanes side by side. Each is an
``sk_lane`` with its own normalization register, key line, tree pipelines
with their copies of every cut, split and leaf memory, and merge with its copy
of the action memory. The lanes run in lockstep: both keys of a beat enter
stage 1 in the same cycle and reach every stage together, so the stage table
above holds for each lane. ``LANES = 1`` builds one lane and is the pipeline
described above.

``sk_ingress`` decodes the 48 TKEEP bits of each lane at the handshake. A
lane with any bit set is loaded into its stage-1 register, marked
``bad_keep`` unless all 48 are set, and ``sk_normalize`` folds that mark into
the line's ``bad_key`` bit, so a malformed key takes exactly the path of a key
whose profile is out of range. Its tag is carried as received. A beat with no
TKEEP bit set completes its handshake and loads nothing. The credit count
takes only beats with a key, and the slot counter runs free as before. The
count of lanes that enter stage 1 in a cycle goes to ``COUNTER[0]``.

A lane's line leaves ``sk_normalize`` from a register at stage 2. The shared
units sample the root state once per lane in the same cycle and send each
lane only its stage-3 line, its descriptors and its spill result, so no port
of ``sk_lane`` carries a table. Every output of ``sk_lane`` leaves a register
except the drain, which is decoded from the key line's registers as in one
lane, and the result, route result and meter result, which take the meter's
answer in stage 39 from the registers of ``sk_meter``. The top joins the
drains of the lanes with ``drain_join``: busy when either lane holds a key
between stage 3 and the last memory read, with the
older of the two oldest epochs. Both keys of a beat carry one epoch, so this
is the rule of one lane applied to the beat.

The result queue stores one beat per entry, with the result, the route result
and a keep bit for each lane. The merges of the lanes push at stage 39 in the
same cycle. The beat is pushed when either lane holds a key, an empty lane is
stored as zero with its keep bit clear, and each keep bit drives the eight
TKEEP bits of its lane on the result port.

The memories of both lanes have the same memory IDs. ``sk_tree`` and
``sk_merge`` pass the lane number and the depth of the image entry to every
``sk_ecc_mem`` of the lane, and each lane returns its own status vector for the
join of the maintenance network.

Root sample per lane
~~~~~~~~~~~~~~~~~~~~

``sk_root`` keeps one copy of the descriptor banks, select and armed bits,
route tables and route selects, default and fail actions, next hops and the
root epoch, and samples them once per lane. Each lane brings its stage-2 line
on its own ``i_line`` port and gets its own ``o_line``, ``o_desc`` and
``o_next_cut0``, which carry only that key's descriptors, route table
descriptor, version fields and cut-0 announcements. Every lane samples the
same registers in the same cycle, so the two keys of a beat see one version
and carry one epoch, and an apply cycle changes the state for both lanes at
once.

In each lane the one-hot decode of the key's profile selects the visible
descriptors, the route flag and the family's one-hot table mask, and the
profile index selects the default action and default next hop, as in the
single-lane sample. The key's ``ipv4`` bit picks each profile's IPv4 or IPv6
table mask ahead of the profile select. The visible descriptors, the visible
route descriptors, their cut-0 bits and the per-profile route flags are
decoded from registers once and shared by the lanes. A lane's sample path
therefore has the depth of the single-lane path, and only the fanout of those
registers doubles. The cut-0 announcement of each lane decodes the profile
again into a select of its own, which synthesis keeps apart, because the
descriptor select drives every descriptor bit and its buffer tree would
otherwise lie on the announcement path. Assertions check that every lane line
carries the root epoch of its sample cycle, that the lanes of a beat carry one
epoch and one fail action and fail next hop, and that two keys of one profile
and family in a beat get the same descriptors, route bit, default action and
default next hop.

Spill search per lane
~~~~~~~~~~~~~~~~~~~~~

``sk_spill`` holds the entries, owners, shadow, active and draining bits and
drain epochs once. Loads, disarms, commits, register reads and the drain
release are unchanged and reach both lanes at the same commit point. Each lane
has its own search, which takes only the lane's stage-3 line from ``sk_root``.
The eligibility mask is formed from that line's valid, bad-key and profile
fields at stage 3 as before. The key's match fields (profile, tag, family bit
and reserved bits cleared) are carried in the unit's own registers to the
stage of each level and move only behind a lookup. Each lane has its own
matchers, masks, running best and delay to stage 32. The ranks of a level's
entries against each other depend on the entries alone, and one registered
copy of them serves both lanes. An entry that either lane's search still
holds is active or draining, so no load can reach it, and the assertions check
this over the masks of every lane.

At ``LANES = 1`` both units behave as before, cycle for cycle. ``sk_spill``
takes one line per lane instead of all 40 stages of the key line, which
removes most of its input pins.

Statistics per lane
~~~~~~~~~~~~~~~~~~~

``sk_stats`` takes one statistics event from each lane (``i_stats``, an array
of ``LANES``) and gives each lane its own statistics memory and its own
read-modify-write pipeline, built from the same code. A lane's read is
forwarded the row of each of the three writes that follow it, as with one
lane. A hit therefore never meets a hit of the other lane in a memory or a
forwarding path, and both lanes can hit one rule in every cycle. One
initialization sweep counter writes the rows of every lane's memory in the
same cycles, so ``o_init_done`` covers all of them and a snapshot that waits
for it waits for every memory.

A snapshot request waits for a cycle in which no lane's input register holds
a hit, as with one lane, and then enters every lane's pipeline in the same
cycle. The tile-row flops of every lane's memory are loaded a cycle ahead, so
the snapshot's read is decided there from the next cycle's hits of both lanes.
Each lane reads the rule's row, takes its newest value through its own
forwarding paths and writes the row back cleared in the same step, so every
hit of either lane is counted in exactly one snapshot, and the hits of one
beat fall on the same side of it. With one lane the snapshot registers load
the forwarded value directly, as before. With two, each lane's forwarded value
is registered first and the sums are formed in the next cycle into the
snapshot registers, so the adders never follow the forwarding multiplexers of
two memories placed apart. A snapshot then takes one cycle longer, and
``o_snap_busy`` covers that cycle.

.. list-table:: Snapshot of a rule with ``LANES = 2``
   :header-rows: 1

   * - Field
     - Value
   * - Packets
     - Sum of the lanes' packet counters, at most 2^32 - 1.
   * - Bytes
     - Sum of the lanes' byte counters, at most 2^40 - 1.
   * - Each flag
     - Set in either lane's row, or the sum passed the maximum.

The saturation interrupt (``o_saturated``) is raised by a flag that goes from
clear to set in either lane's own row. A sum that passes the maximum sets the
snapshot's flag only. Two lanes that set a flag in the same cycle give one
pulse. With two lanes the statistics memory is built twice, at the default
size 2 x 512 ``fakeregfile`` tiles.

Lane fields of the control registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sk_csr`` has a ``LANES`` parameter, which ``CONFIG1`` [31:30] reads. The
event counters take the number of keys that entered stage 1 in the cycle and
one ``result_events_t`` from each lane. A lane counts a key when its number is
below the key count or its events carry the key bit. Each counter's input
register holds the number of its events in the cycle, 0 to ``LANES``, and the
32-bit counter adds that number in the next cycle, so no adder sits behind a
unit boundary. Counters 7 to 10 keep their single sources.

The injection lane, ``INJECT`` [20], is stored with the memory ID at the write
handshake and leaves on ``o_inject_lane`` with the injection command. The lanes
of the last corrected error and of the log head come from ``sk_ecc`` and are
shown in ``CORR_LAST`` [24] and ``UE_LOG`` [24]. With one lane all three read
as zero, and the injection lane is sent as zero, whatever was written or
reported.

.. list-table:: Ports added for two lanes
   :header-rows: 1

   * - Unit
     - Port
     - Direction
     - Type
     - Use
   * - ``sk_stats``
     - ``i_stats``
     - in
     - ``stats_event_t`` x ``LANES``
     - Hit of each lane, replacing the single event.
   * - ``sk_csr``
     - ``i_keys_accepted``
     - in
     - 2 bits
     - Keys that entered stage 1 in the cycle, 0 to ``LANES``.
   * - ``sk_csr``
     - ``i_events``
     - in
     - ``result_events_t`` x ``LANES``
     - Result events of each lane, replacing the single set.
   * - ``sk_csr``
     - ``o_inject_lane``
     - out
     - 1
     - Lane whose copy takes the injection, valid with ``o_inject``.
   * - ``sk_csr``
     - ``i_corr_last_lane``, ``i_ue_head_lane``
     - in
     - 1, 1
     - Lanes of ``CORR_LAST`` and of the log head.
