Steinkjer-ACL interface specification
=====================================

Steinkjer-ACL classifies each key of an accepted beat of its key port (one
key per beat, or two with ``LANES = 2``) against the rule set of the key's
policy profile and returns, on its result port, the
matching rule with the lowest priority value together with its action. Beside
it, on the result sideband, every key gets a route result: the best entry of
the route table that its profile selects for the key's address family, and
that entry's next hop, and a metered result gets its meter's color. Every
result leaves exactly L = 40 cycles after its key was accepted, unless the
result port applies back-pressure. Rule sets are written through the image port
into shadow regions and made current by commits on the control port, without
stopping lookups.

This document defines what is seen at the ports and registers. Everything a
testbench needs to predict a result, a response or a register value is stated
here.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``PROFILES``
     - 1 to 64
     - 16
     - Policy profiles. Profile numbers are 0 to ``PROFILES`` - 1.
   * - ``TREES``
     - 1 to 4
     - 4
     - Tree pipelines, which is also the number of trees per profile.
   * - ``LEAF_SIZE``
     - 4 or 8
     - 8
     - Rule slots read by one leaf access.
   * - ``RULES``
     - 1,024 to 32,768, a power of two
     - 32,768
     - Rule capacity and rule ID space.
   * - ``SPILL``
     - 16 to 64, a multiple of 8
     - 64
     - Spill bank entries.
   * - ``REGIONS``
     - 2 to 128
     - 2 x ``PROFILES``
     - Regions per tree pipeline.
   * - ``ROUTE_TABLES``
     - 1 to 16
     - 4
     - Route tables, walked by the last tree pipeline.
   * - ``LANES``
     - 1 or 2
     - 1
     - Keys per beat of the key port, each searched by its own lookup lane.

``TREES`` rounded up to a power of two is written ``T2`` below. The share of one
tree pipeline is ``S = RULES / T2``.

.. list-table:: Memory depths
   :header-rows: 1

   * - Memory
     - Rows
     - Row contents
   * - Cut level 0 (per pipeline)
     - ``S``
     - one cut word
   * - Cut level 1 (per pipeline)
     - ``2 S``
     - one cut word
   * - Split levels 0 to 5 (per pipeline, each)
     - ``S / 8``
     - one split node
   * - Leaf (per pipeline)
     - ``2 S / LEAF_SIZE``
     - ``LEAF_SIZE`` rule slots, one per column
   * - Action (shared)
     - ``RULES / 2``
     - four action words

Ports
-----

The block has one clock, ``i_clk`` (425 MHz), and one synchronous active-low
reset, ``i_rst_n``. All AXI ports follow the AMBA AXI4, AXI4-Lite and
AXI4-Stream protocol specifications.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``i_key_tvalid``, ``o_key_tready``, ``i_key_tdata``, ``i_key_tkeep``
     - in, out, in, in
     - 1, 1, 384 x ``LANES``, 48 x ``LANES``
     - Key stream slave. Up to ``LANES`` keys per beat (see `Beats and
       lanes`_).
   * - ``o_res_tvalid``, ``i_res_tready``, ``o_res_tdata``, ``o_res_tuser``,
       ``o_res_tkeep``
     - out, in, out, out, out
     - 1, 1, 64 x ``LANES``, 64 x ``LANES``, 8 x ``LANES``
     - Result stream master. One result beat per key beat, in key order.
       ``o_res_tuser`` carries the route result and the meter result of the
       key in the same lane of the same beat.
   * - ``i_img_aw*``, ``i_img_w*``, ``o_img_b*`` and ready/valid
     - slave
     - data 128, address 40, ID 4
     - Image port write channels: ``awid``, ``awaddr``, ``awlen``,
       ``awsize``, ``awburst``, ``awlock``, ``awcache``, ``awprot``,
       ``awqos``, ``wdata``, ``wstrb``, ``wlast``, ``bid``, ``bresp``.
       ``awlock``, ``awcache``, ``awprot`` and ``awqos`` are ignored.
   * - ``i_img_ar*``, ``o_img_r*`` and ready/valid
     - slave
     - data 128, address 40, ID 4
     - Image port read channels: ``arid``, ``araddr``, ``arlen``,
       ``arsize``, ``arburst``, ``arlock``, ``arcache``, ``arprot``,
       ``arqos``, ``rid``, ``rdata``, ``rresp``, ``rlast``. Only ``arid``
       and ``arlen`` are used. Every read beat is answered with SLVERR.
   * - ``i_csr_*``, ``o_csr_*``
     - slave
     - data 32, address 16
     - AXI4-Lite control port. ``awprot`` and ``arprot`` are ignored.
   * - ``o_irq``
     - out
     - 1
     - Interrupt, level, high while ``INT_STATUS & INT_ENABLE`` is not zero.

Key format
----------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 127:0
     - ``src_addr``
     - Source address. IPv4 in bits 31:0 when ``ipv4`` is set.
   * - 255:128
     - ``dst_addr``
     - Destination address. IPv4 in bits 159:128 when ``ipv4`` is set.
   * - 271:256
     - ``src_port``
     - Source port.
   * - 287:272
     - ``dst_port``
     - Destination port.
   * - 295:288
     - ``protocol``
     - IP protocol.
   * - 307:296
     - ``vlan``
     - VLAN ID.
   * - 313:308
     - ``dscp``
     - DSCP.
   * - 321:314
     - ``tcp_flags``
     - TCP flags.
   * - 329:322
     - ``ingress_port``
     - Ingress port.
   * - 345:330
     - ``frame_length``
     - Frame length in bytes.
   * - 351:346
     - ``profile``
     - Policy profile.
   * - 367:352
     - ``tag``
     - Returned unchanged in the result.
   * - 368
     - ``ipv4``
     - The addresses are IPv4.
   * - 383:369
     - reserved
     - Ignored.

When ``ipv4`` is set, each address is replaced by the IPv4-mapped IPv6 address
``::ffff:a.b.c.d`` (bits 127:48 zero, bits 47:32 ones, bits 31:0 the IPv4
address taken from bits 31:0 of the field). Bits 127:32 of the field are
ignored. All matching is done on the mapped 128-bit addresses, so an IPv4 rule
is written with a prefix of 96 plus its IPv4 prefix length.

Result format
-------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 15:0
     - ``tag``
     - The key's tag.
   * - 30:16
     - ``rule_id``
     - Winning rule ID. Zero when ``hit`` is clear.
   * - 31
     - ``hit``
     - A rule matched.
   * - 32
     - ``spill_hit``
     - The winning rule is a spill bank entry.
   * - 33
     - ``err_uncorrectable``
     - An uncorrectable memory error was seen on the key's path.
   * - 34
     - ``err_bad_key``
     - The key's profile is not below ``PROFILES``, or its lane's TKEEP
       bits were mixed.
   * - 63:35
     - ``action``
     - The action word (below).

.. list-table:: Action word (29 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 1:0
     - ``verdict``
     - 0 drop, 1 permit, 2 redirect to inspection queue ``queue``,
       3 redirect to software.
   * - 7:2
     - ``queue``
     - Inspection queue.
   * - 8
     - ``mirror``
     - Mirror the frame.
   * - 12:9
     - ``rate_class``
     - Rate class.
   * - 28:13
     - ``flow_mark``
     - Flow mark.

The reset value of every action register of the block (fail action and default
actions) is verdict 3 (redirect to software) with all other fields zero, which
reads as ``0x00000003``.

.. list-table:: Result sideband (``o_res_tuser``)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 15:0
     - ``next_hop``
     - Next hop (see `Route lookup`_).
   * - 30:16
     - ``route_id``
     - Rule ID of the winning route entry. Zero when ``route_hit`` is clear.
   * - 31
     - ``route_hit``
     - A route entry matched.
   * - 32
     - ``metered``
     - The result was metered (see `Meters`_).
   * - 34:33
     - ``color``
     - Meter color, 0 green, 1 yellow, 2 red. Zero when ``metered`` is clear.
   * - 63:35
     - reserved
     - Zero.

Beats and lanes
---------------

Lane ``l`` of a key beat is ``i_key_tdata`` bits ``384 l + 383`` to ``384 l``
with ``i_key_tkeep`` bits ``48 l + 47`` to ``48 l``, and lane ``l`` of a result
beat is ``o_res_tdata`` and ``o_res_tuser`` bits ``64 l + 63`` to ``64 l`` with
``o_res_tkeep`` bits ``8 l + 7`` to ``8 l``. Each lane of a key beat holds one
key in the format above. With ``LANES = 1`` there is one lane.

A lane carries a key when all 48 of its TKEEP bits are set, and it is empty
when all of them are clear. A lane with some TKEEP bits set and others clear
carries a malformed key. A malformed key gets a result like a key whose
profile is not below ``PROFILES``: the fail action with ``err_bad_key`` set,
the tag from its TDATA bits as received, and the fail next hop without a route
hit.

A beat is admitted by the rules of `Admission`_ whether or not it carries a
key. A beat whose lanes are all empty is taken and discarded. It gives no
result beat, takes no place in the admission limit and counts in no counter.
Every other beat gives exactly one result beat, in the order of the key beats,
at the latency of `Latency`_. Lane ``l`` of the result beat holds the result
and the route result of lane ``l``'s key with its eight TKEEP bits set, and an
empty lane's TKEEP bits are clear with its TDATA and TUSER bits zero.

The keys of one beat are classified against the rule-set versions current in
the cycle the beat is accepted, so a commit point applies to every lane of a
beat alike. Apart from that each key is classified on its own, exactly as a
single key is.

Classification
--------------

A rule has the fields of the table in `Rule fields`_. A key matches a rule when
every condition holds:

* the top ``src_len`` bits of the key's ``src_addr`` equal those of
  ``src_value`` (a length of 0 matches every address, a length above 128 reads
  as 128), and likewise for ``dst_addr`` with ``dst_value`` and ``dst_len``;
* ``src_port_lo <= src_port <= src_port_hi``, likewise for ``dst_port`` and
  for ``frame_length`` with ``length_lo`` and ``length_hi``;
* ``(key & mask) == (value & mask)`` for protocol, VLAN, DSCP, TCP flags and
  ingress port.

The result of a key is defined by a linear search over the rule-set version of
its profile that is current in the cycle the key is accepted (see
`Commits and versions`_). That version consists of the rules of the profile's
trees, the profile's active spill entries and the profile's default action.
The winner is the matching rule with the lowest ``priority``, and among equal
priorities the lowest ``rule_id``. When a spill entry and a tree rule have equal
priority and equal rule ID, the spill entry wins, so a rule can be patched
through the spill bank under its own ID. Between two spill entries of equal
rank the lower entry number wins, and between two trees the lower tree index
wins. Within one tree, slots with equal priority and rule ID must name the same
action word, because the slot that wins among them is not specified.

The result is formed by the first case that applies:

.. list-table::
   :header-rows: 1

   * - Case
     - ``action``
     - ``hit``
     - ``spill_hit``
     - ``rule_id``
     - Error flags
   * - ``profile >= PROFILES``
     - fail action
     - 0
     - 0
     - 0
     - ``err_bad_key``
   * - Uncorrectable error on the key's path
     - fail action
     - 0
     - 0
     - 0
     - ``err_uncorrectable``
   * - No rule matches
     - the profile's default action
     - 0
     - 0
     - 0
     - none
   * - A spill entry wins
     - the entry's action
     - 1
     - 1
     - the entry's rule ID
     - none
   * - A tree rule wins
     - the action word named by the slot
     - 1
     - 0
     - the slot's rule ID
     - none

The key's path is every cut word and split node that its lookup reads in any
tree, the ``n`` slots of each leaf it searches, and the action word of the
tree rule that wins the key (none when a spill entry wins). Other slots read
in the same leaf access are not part of the path. A single-bit error is
corrected and changes nothing in the result or its timing. An uncorrectable
error on a word the lookup does not read has no effect on that key. The fail
action and the default action are the values current for keys accepted in that
cycle (see `Control registers`_).

Tree walk
~~~~~~~~~

Each tree of a profile is named by a root descriptor. The walk visits the
levels in the fixed order cut 0, cut 1, split 0 to split 5, leaf. A pointer
names the level that holds its target. A level acts only if the current pointer
names it, so a tree may skip levels. A pointer that names a level already
passed, level 0 (none) or a code above 9 gives a miss in that tree. A
descriptor whose valid bit is clear gives a miss in that tree.

* Cut level: the index is
  ``((src_addr >> src_shift) & mask(src_bits)) << dst_bits | ((dst_addr >> dst_shift) & mask(dst_bits))``,
  truncated to 8 bits, where ``mask(n)`` has the low ``n`` bits set, a bit
  count above 8 reads as 8 and address bits above 127 read as zero. The cut
  word at row ``(address + index) mod depth`` gives the next pointer and, when
  that pointer names a cut level, its cut parameters.
* Split level: the node at row ``address mod depth`` compares the value ``v``
  of its field with three thresholds and takes child 0 if ``v <= t0``, else
  child 1 if ``v <= t1``, else child 2 if ``v <= t2``, else child 3. Ports
  and protocol are compared zero-extended to 128 bits, and field codes 5 to 7
  give ``v = 0``.
* Leaf: the pointer's ``address`` is the first slot ``s0`` and its ``count``
  is the number of slots ``n`` (a count above ``LEAF_SIZE`` reads as
  ``LEAF_SIZE``). Slots ``s0`` to ``s0 + n - 1`` are searched, modulo the
  number of slots of the pipeline (``2 S``). A slot takes part only when its
  valid bit is set. The best matching slot is the tree's result.

Route lookup
------------

Route tables are trees of the same image format as rule trees, held in regions
of the last tree pipeline (pipeline ``TREES - 1``) and named by route
descriptors, one per table. There are ``ROUTE_TABLES`` tables, numbered from
0. A table is not owned by a profile: any number of profiles can select it,
and one route commit changes it for all of them at once.

Each profile has a route select, which names an IPv4 table and an IPv6 table,
each with an enable bit. The two may name the same table. The key's ``ipv4``
bit picks one of the two. A
profile routes when its current route select has either enable bit set. For a
key of a profile that routes, the last pipeline walks the selected table
instead of the profile's own tree. For a key of a family whose table is not
enabled, the last pipeline reads no memory. The rule-set version of a profile
that routes has no tree in the last pipeline (a commit that would give it one
is refused, see `Commits and versions`_), so a profile that routes keeps its
rule trees in the other pipelines and the spill bank. With ``TREES = 1`` it has only the spill
bank. A profile that does not route uses the last pipeline for its own tree
as before, and its keys get no route hit.

A route entry is a leaf slot. It matches a key exactly as a rule does (see
`Classification`_), so an entry can also match fields other than the
destination address. Among the matching entries of the table, the one with the
lowest ``priority`` wins, and among equal priorities the lowest ``rule_id``.
Entries with equal priority and rule ID in one table must carry the same
next hop. The winner's ``rule_id`` is the route ID and its 16-bit
``action_index`` is the next hop. Route IDs are any 15-bit values, not limited
by ``RULES``, because they index no memory. No action word is read for a route entry,
and a route entry never changes ``o_res_tdata``. Statistics count rule winners
only.

The route result of a key is defined by a linear search over the entries of
the table that the key's profile selects for the key's family, in the version
current in the cycle the key is accepted, and it is formed by the first case
that applies:

.. list-table::
   :header-rows: 1

   * - Case
     - ``route_hit``
     - ``next_hop``
     - ``route_id``
   * - ``profile >= PROFILES``
     - 0
     - ``FAIL_NEXT_HOP``
     - 0
   * - Uncorrectable error on the key's path (which includes the walk of its
       route table)
     - 0
     - ``FAIL_NEXT_HOP``
     - 0
   * - The profile does not route, the key's family has no enabled table, or
       no entry matches
     - 0
     - the profile's default next hop
     - 0
   * - A route entry wins
     - 1
     - the entry's next hop
     - the entry's rule ID

``o_res_tdata`` is formed as in `Classification`_ in every case. For a key of
a profile that routes, the key's path includes the cut words, split nodes and
leaf slots that the walk of its route table reads, and no word of the
profile's own last-pipeline tree. The fail next hop and the default next hop
are the values current for keys accepted in that cycle (see
`Control registers`_).

IPv4 and IPv6 keys are kept apart by the route select because an IPv4 key's
mapped address ``::ffff:a.b.c.d`` lies inside IPv6 prefixes such as ``::/0``.
An IPv4 key is searched only in the IPv4 table and an IPv6 key only in the
IPv6 table, whatever prefixes either holds.

Longest-prefix routing
~~~~~~~~~~~~~~~~~~~~~~

For longest-prefix routing the host gives an entry for a destination prefix of
length ``n`` of the mapped address (``96 + n`` for an IPv4 prefix of length
``n``) the priority ``128 - n`` and a wildcard in every other field (source
length 0, full port and length ranges, zero masks). The longest matching
prefix then has the lowest priority and wins. Route IDs break no tie in a
table without duplicate prefixes.

Route capacity
~~~~~~~~~~~~~~

A route table uses the last pipeline's memories, shared with the rule trees
that other profiles place there, and the host divides them by region bounds.
A hitless update of a table needs a FREE region that can hold the new table
while the old one stays ACTIVE. The table below gives, for each configuration
that is shipped or swept, the leaf slots of the last pipeline (``2 S``) and
the entries of one table that can be updated hitlessly when the pipeline holds
nothing else (``S``, half the slots). A table whose layout copies an entry
into several leaves needs one slot for each copy. Because a key searches one
leaf of at most ``LEAF_SIZE`` slots, every address must be covered by at most
``LEAF_SIZE`` entries of its leaf, so the host leaves out prefixes that a
longer prefix hides completely within a leaf's address range. The cut and split memories
limit the number of leaves and nodes as for any tree.

.. list-table::
   :header-rows: 1

   * - Configuration
     - ``TREES``, ``RULES``
     - Leaf slots of the last pipeline
     - Entries, hitless update
   * - default, ``leaf4``, ``profiles1``, ``profiles64``, ``spill32``
     - 4, 32,768
     - 16,384
     - 8,192
   * - ``rules4k``
     - 4, 4,096
     - 2,048
     - 1,024
   * - ``trees1``
     - 1, 32,768
     - 65,536
     - 32,768
   * - ``trees2``
     - 2, 32,768
     - 32,768
     - 16,384
   * - ``trees3``
     - 3, 32,768
     - 16,384
     - 8,192
   * - ``small``
     - 1, 1,024
     - 2,048
     - 1,024
   * - top-level tests (``TREES = 1``, ``RULES = 2,048``)
     - 1, 2,048
     - 4,096
     - 2,048
   * - top-level tests (``TREES = 2``, ``RULES = 2,048``)
     - 2, 2,048
     - 2,048
     - 1,024
   * - smallest swept (``TREES = 4``, ``RULES = 1,024``)
     - 4, 1,024
     - 512
     - 256

Memory image formats
--------------------

The host builds the trees and writes them as rows. Check bits are computed by
the block and never supplied by the host. Every field below is unsigned and
little-endian within the row.

Pointer (24 bits)
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 3:0
     - ``level``
     - 0 none, 1 cut 0, 2 cut 1, 3 to 8 split 0 to 5, 9 leaf.
   * - 19:4
     - ``address``
     - Row of the node, or first slot of the leaf.
   * - 23:20
     - ``count``
     - Slots of the leaf. Ignored for other levels.

Cut parameters (22 bits)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 6:0
     - ``src_shift``
   * - 10:7
     - ``src_bits``
   * - 17:11
     - ``dst_shift``
   * - 21:18
     - ``dst_bits``

Cut word (46 bits, one beat)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits 23:0 hold the pointer and bits 45:24 the cut parameters for the pointer's
target. Bits 127:46 of the beat are ignored.

Split node (483 bits, four beats)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 2:0
     - ``field``
     - 0 ``src_addr``, 1 ``dst_addr``, 2 ``src_port``, 3 ``dst_port``,
       4 ``protocol``.
   * - 130:3
     - ``t0``
     - Threshold 0.
   * - 258:131
     - ``t1``
     - Threshold 1.
   * - 386:259
     - ``t2``
     - Threshold 2.
   * - 410:387
     - ``child0``
     - Pointer.
   * - 434:411
     - ``child1``
     - Pointer.
   * - 458:435
     - ``child2``
     - Pointer.
   * - 482:459
     - ``child3``
     - Pointer.

Rule fields
~~~~~~~~~~~

The first 483 bits of a leaf slot and of a spill entry share this layout.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 127:0
     - ``src_value``
   * - 135:128
     - ``src_len``
   * - 263:136
     - ``dst_value``
   * - 271:264
     - ``dst_len``
   * - 287:272
     - ``src_port_lo``
   * - 303:288
     - ``src_port_hi``
   * - 319:304
     - ``dst_port_lo``
   * - 335:320
     - ``dst_port_hi``
   * - 351:336
     - ``length_lo``
   * - 367:352
     - ``length_hi``
   * - 375:368
     - ``proto_value``
   * - 383:376
     - ``proto_mask``
   * - 395:384
     - ``vlan_value``
   * - 407:396
     - ``vlan_mask``
   * - 413:408
     - ``dscp_value``
   * - 419:414
     - ``dscp_mask``
   * - 427:420
     - ``flags_value``
   * - 435:428
     - ``flags_mask``
   * - 443:436
     - ``ingress_value``
   * - 451:444
     - ``ingress_mask``
   * - 467:452
     - ``priority``
   * - 482:468
     - ``rule_id``

Leaf slot (500 bits, four beats)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits 482:0 are the rule fields, bits 498:483 the action index and bit 499 the
valid bit. The action index names word ``index mod 4`` of row
``(index / 4) mod (RULES / 2)`` of the action memory. In a route table the
action index is the entry's next hop, and no action word is read.

Action row (four words, one beat)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Word ``i`` occupies beat bits ``32 i + 28`` to ``32 i``. Bits ``32 i + 31`` to
``32 i + 29`` are ignored.

Root descriptor (54 bits)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``valid``
     - The tree exists. When clear, the tree gives a miss and names no
       region.
   * - 7:1
     - ``region``
     - The region that holds the tree in its pipeline.
   * - 29:8
     - cut parameters
     - Used when the pointer names a cut level.
   * - 53:30
     - pointer
     - The tree's first node.

A route descriptor has the same format. Its region is a region of the last
pipeline.

Spill entry (512 bits)
~~~~~~~~~~~~~~~~~~~~~~

Bits 482:0 are the rule fields and bits 511:483 the entry's action word. An
entry has no valid bit of its own. Its owner profile is given when it is
loaded.

SECDED protection
~~~~~~~~~~~~~~~~~

Every cut word, split node, leaf slot and action word is stored as one extended
Hamming codeword: the data bits, then ``r`` check bits with
``2^r >= data bits + r + 1``, then one overall parity bit. The stored widths
are 53 (cut word), 493 (split node), 510 (leaf slot) and 36 (action word). An
action row stores its four codewords side by side, word 0 lowest. Error
injection (below) names bit positions in this stored row, counted from 0.

Image port
----------

The image port carries only memory rows. An address names a target memory, a
tree pipeline, a region and a byte offset.

.. list-table:: Image address
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 39:36
     - ``target``
     - 0 cut 0, 1 cut 1, 2 to 7 split 0 to 5, 8 leaf, 9 action.
   * - 35:34
     - ``pipeline``
     - Tree pipeline.
   * - 33:27
     - ``region``
     - Region of that pipeline whose bounds and state apply.
   * - 26:0
     - ``offset``
     - Byte offset within the memory.

Cut and action rows are one 16-byte beat, so ``row = offset / 16``. Split rows
and leaf slots are four beats, so ``row = offset / 64`` for a split memory. For
the leaf, ``offset / 64`` is the slot number ``s``, which is written to column
``s mod LEAF_SIZE`` at row ``s / LEAF_SIZE``. Beat ``k`` of a row carries row
bits ``128 k + 127`` to ``128 k``. The action target writes the shared action
memory, and the region named in the address supplies the action range that is
checked.

A burst is checked once, at its address handshake, in this order:

.. list-table::
   :header-rows: 1

   * - Condition
     - Response
     - Effect
   * - ``target`` above 9, ``pipeline >= TREES`` or ``region >= REGIONS``
     - DECERR
     - Nothing is written.
   * - ``awsize`` not 4, ``awburst`` not INCR, offset not on a row
       boundary, or ``awlen + 1`` not a multiple of the row's beats
     - SLVERR
     - Nothing is written.
   * - Region DRAINING, including a region retired by a commit whose drain has
       not started
     - none yet
     - The address is held (``o_img_awready`` low) until the region is FREE,
       then checked again.
   * - Region ACTIVE
     - SLVERR
     - Nothing is written.
   * - Any row of the burst outside the region's bounds for that memory (for
       the leaf, the row ``s / LEAF_SIZE``)
     - SLVERR
     - Nothing is written.
   * - Otherwise
     - OKAY, unless a strobe fault follows
     - Every row is written.

The W beats of a refused burst are accepted and discarded. Within an accepted
burst, a row with any beat whose ``wstrb`` is not all ones is discarded, and the
burst ends with SLVERR; the other rows of that burst are written. A discarded
row stops counting as an unwritten row of its region in the same way as a
written one. The B response of an accepted burst is sent only after every one
of its rows has been written into its memory or discarded, and after the
region's count of unwritten rows has taken the last of them, so a ``COMMIT``
or bounds write whose handshake comes after the B handshake never finds a row
of that burst unwritten. Responses leave in the order of the address
handshakes, with the burst's ID. Several bursts can be outstanding. While an
address is held, no later address is taken.

An accepted row is written in a free cycle of its memory, which is a cycle in
which no key reads that memory. At full admitted load a memory that every key
reads has one free cycle in eight, and a burst to that memory writes one row
in each of them. The one exception is a memory whose scrub read or scrub
write-back waits while its image rows stream: after 15 consecutive image rows
written while it waits, it takes the next free cycle, so the image rows of a
burst take at least 15 of every 16 free cycles.

With ``LANES = 2`` every memory that keys read has one copy in each lane, and
the host sees one memory. An image row is written to every copy, each in a
free cycle of that copy, and it lands (for B, region counts and commit
refusals) when the last copy has written it. A cycle is free in every copy of
a memory at least once in eight at full admitted load, and a burst to one
memory writes one row in each cycle that is free in every copy, with the same
scrub turn as above. To give that rate, each copy's slot holds two image rows
and the head holds two image credits per memory. The credit loop, from the
last copy's write of a row to the next row waiting in every copy, is 9 cycles
long.

Every read burst is answered with ``arlen + 1`` beats of SLVERR, data zero,
RLAST on the last beat, and the burst's ID. One read burst is answered at a
time, and ARREADY is low until its last beat has been taken.

Every burst answered with DECERR or SLVERR, including one that ends with
SLVERR because of a strobe fault, increments the image error counter and sets
``INT_STATUS.IMAGE_ERROR`` after its B handshake.

Regions
-------

Each tree pipeline has ``REGIONS`` regions. A region holds one row range per
memory of its pipeline (cut 0, cut 1, split 0 to 5, leaf) and one range of the
shared action memory. A range is given by its first and last row; a range whose
first row is above its last row is empty. After reset every range is empty and
every region is FREE.

.. list-table:: Region states
   :header-rows: 1

   * - State
     - Meaning
     - Image writes
   * - FREE
     - Named by no current descriptor and read by no key in flight.
     - Accepted within the bounds.
   * - ACTIVE
     - Named by the current descriptor of some (profile, tree), or of a
       route table.
     - Refused with SLVERR.
   * - DRAINING
     - Retired by a commit, possibly still read by keys in flight.
     - Held until FREE.

A region becomes ACTIVE at the commit point T of the commit that makes it
current, so an image address presented in cycle T or later is refused. The
region it replaces is DRAINING from cycle T, so an image address for it is held
from T on. It becomes FREE once every key
accepted before the commit point has passed its last memory read, no earlier
than cycle T + 3 and no later than cycle T + 35. A testbench must not rely on
the exact cycle within that window.

A bounds write is refused (SLVERR, no change) unless the region is FREE and has
no accepted row that has not yet been written, the last row is below the
memory's depth (for a non-empty range), and the new range overlaps no non-empty
range of the same memory held by another region of the same pipeline. For the
action range the check covers every region of every pipeline, because the
action memory is shared. An empty range is never an overlap. Bounds are not
checked against the rows that the trees' pointers name, so a malformed image
can only misroute its own keys.

Commits and versions
--------------------

Each (profile, tree) has two descriptor banks and a select bit. A descriptor
write goes to the bank that is not selected and arms the tree. A commit names a
profile, a tree mask and a spill flag, and makes the armed descriptors of the
masked trees, the profile's armed spill entries (when the spill flag is set)
and the profile's staged default action current, all at once.

A profile's version also holds its route select and its default next hop,
which the commit makes current from their staged values with the default
action.

Each route table has two descriptor banks, a select bit and an armed state of
its own, like a (profile, tree). A descriptor write in route form goes to the
table's bank that is not selected and arms the table. A route commit names one
table and makes its armed descriptor current for every profile that selects
the table. Route commits and profile commits are one sequence of commits, in
control-port order, with one epoch count.

A commit is a write to ``COMMIT``, in profile form or in route form. Its B
response comes within 8 cycles of the write's handshake. The cycle in which B is first offered (``o_csr_bvalid``
rises) is the commit point, T. The commit is evaluated in cycle T - 1, against
the region states and the accepted rows of that cycle.

* Every key of the profile accepted in cycle T or later sees the new version.
  Every key accepted before T sees the old one. This holds for keys accepted
  in T - 2, T - 1, T and T + 1 alike. For a route commit, the same holds for
  the keys of every profile that selects the table.
* A key sees exactly one version: all trees, spill entries, the default
  action, the route select and the default next hop of one commit of its
  profile, and the route table of one route commit, each the one current in
  the cycle the key is accepted.
* The commit is refused, with SLVERR and no change at all, for the first
  reason that applies:

.. list-table:: Commit status codes
   :header-rows: 1

   * - Code
     - Name
     - Reason
   * - 0
     - OK
     - The commit took effect.
   * - 4
     - BAD_PROFILE
     - ``profile >= PROFILES``.
   * - 5
     - BAD_MASK
     - The mask has a bit at or above ``TREES``, or the mask is zero and the
       spill flag is clear.
   * - 1
     - NOT_ARMED
     - A masked tree has no descriptor written since its last commit.
   * - 2
     - REGION_BUSY
     - An armed descriptor with its valid bit set names a region that is not
       below ``REGIONS``, or is not FREE and is not the region already current
       for that (profile, tree).
   * - 3
     - ROWS_PENDING
     - Such a region has an image row that was accepted (its address
       handshake in an earlier cycle or in the commit's evaluation) and is not
       yet written.
   * - 6
     - ROUTE_CONFLICT
     - The profile's staged route select enables a table, and the profile's
       descriptor for the last pipeline would have its valid bit set after the
       commit (the armed descriptor if the mask names the last pipeline, the
       current one otherwise).

A route commit is refused for the first of these reasons that applies:

.. list-table:: Route commit status codes
   :header-rows: 1

   * - Code
     - Name
     - Reason
   * - 7
     - BAD_TABLE
     - The table is not below ``ROUTE_TABLES``.
   * - 1
     - NOT_ARMED
     - The table has no descriptor written since its last route commit.
   * - 2
     - REGION_BUSY
     - The armed descriptor has its valid bit set and names a region that is
       not below ``REGIONS``, or is not FREE in the last pipeline and is not
       the region already current for the table.
   * - 3
     - ROWS_PENDING
     - That region of the last pipeline has an image row that was accepted and
       is not yet written, as above.

The precedence is the order of the table rows. A refused commit increments the
refused-commit counter, records its code in ``COMMIT_STATUS`` and sets
``INT_STATUS.COMMIT_REFUSED``.

On success the named regions become ACTIVE and the regions of the masked
trees' previous descriptors become DRAINING, both at T. A descriptor that names the
region already current for that tree keeps it ACTIVE. A masked tree whose new
descriptor has its valid bit clear stops matching, and its previous region is
retired. The armed state of the masked trees is cleared. A commit with a clear
spill flag leaves the spill bank untouched, and a commit with a zero tree mask
changes only the spill bank, the default action, the route select and the
default next hop. A successful route commit makes the table's region ACTIVE in
the last pipeline and retires the table's previous region there, both at T,
under the same rules. It changes no profile state and no spill entry. A route
commit whose descriptor has its valid bit clear retires the table's region,
and from T the keys of every profile that selects the table get the default
next hop with ``route_hit`` clear. A refused commit of either form leaves every
staged value staged.

The control port executes no write after a ``COMMIT`` until two cycles after
its B was first offered. Descriptor writes, spill loads, disarms,
default-action, route-select and default-next-hop writes that follow a commit
therefore act on the next version. Commits of both forms issued back to back
take effect in control-port order, each at its own commit point.

Spill bank
----------

The spill bank holds ``SPILL`` entries, each a complete rule with its own
action, searched beside the trees for every key.

.. list-table:: Spill entry states
   :header-rows: 1

   * - State
     - Meaning
   * - FREE
     - Not active and not draining. It may hold a shadow bit.
   * - ACTIVE
     - Matched by keys of its owner profile. Its shadow bit may have been
       cleared by a disarm.
   * - DRAINING
     - Deactivated by a commit, possibly still read by keys in flight.

An entry is written through sixteen staging registers and one ``SPILL_LOAD``
command, which is refused unless the entry is FREE. The load writes the
entry's contents, its owner profile and its shadow bit in one cycle.
``SPILL_DISARM`` clears the shadow bit of an entry. A commit of profile P with
the spill flag set makes every entry owned by P active exactly when its shadow
bit is set, and leaves entries owned by other profiles alone. An entry that
goes from active to inactive is DRAINING and becomes FREE under the same rule
as a region. With back-to-back control writes (sixteen staging writes, the
load and the commit), a spill rule is live for keys accepted from the commit
point on, which is within 64 cycles of its first staging write.

Control registers
-----------------

The control port is an AXI4-Lite slave with 32-bit registers at 16-bit byte
addresses. It accepts one write per cycle and executes writes in order. The
address and data of a write are taken in the same cycle, so AWREADY and WREADY
are high together and only while AWVALID and WVALID are both high.
Address bits 1:0 are ignored. Bits outside a register's fields are ignored
on write and read as zero. A write to an unmapped address, or a read of
one, gets DECERR with read data zero. A write whose ``wstrb`` is not ``0xF``
to a mapped address is refused with SLVERR. A write to a read-only register,
and a read of a write-only one, get SLVERR with read data zero. A read of
``REGION_BOUNDS`` or ``REGION_STATE`` while ``REGION_SELECT`` is out of range,
of ``SPILL_STATE`` while ``SPILL_SELECT`` is not below ``SPILL``, or of
``DEFAULT_ACTION[p]``, ``ROUTE_SELECT[p]`` or ``DEFAULT_NEXT_HOP[p]`` for
``p >= PROFILES`` gets SLVERR with data zero. A
refused write changes nothing. A read returns the effect of every write whose B
was already offered.

A read takes its data and response from the registers in the cycle after its
address handshake, and RVALID is first asserted two cycles after that, so the
read latency is three cycles. At most two reads are open at a time, and
ARREADY is low while two are waiting for their R handshake.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ``ID``
     - RO
     - 0x534B0100
     - Block identifier.
   * - 0x0004
     - ``CONFIG0``
     - RO
     -
     - [7:0] ``PROFILES``, [11:8] ``TREES``, [15:12] ``LEAF_SIZE``,
       [23:16] ``SPILL``, [31:24] L.
   * - 0x0008
     - ``CONFIG1``
     - RO
     -
     - [16:0] ``RULES``, [24:17] ``REGIONS``, [29:25] ``ROUTE_TABLES``,
       [31:30] ``LANES`` - 1, so that a build of one lane reads as before.
   * - 0x0010
     - ``STATUS``
     - RO
     - 0x00000002
     - [0] ``INIT_DONE``, [1] ``UPDATE_IDLE`` (no image write burst is
       being checked, written or answered, and no read burst is being
       answered).
   * - 0x0020
     - ``INT_STATUS``
     - W1C
     - 0
     - [0] ``COMMIT_REFUSED``, [1] ``IMAGE_ERROR``, [2] ``UNCORRECTABLE``,
       [3] ``LOG_OVERFLOW``, [4] ``STATS_SATURATED``.
   * - 0x0024
     - ``INT_ENABLE``
     - RW
     - 0
     - Same bits. ``o_irq`` is high while ``INT_STATUS & INT_ENABLE`` is not
       zero.
   * - 0x0030
     - ``FAIL_ACTION``
     - RW
     - 0x00000003
     - [28:0] action word used for bad keys and uncorrectable errors.
   * - 0x0034
     - ``FAIL_NEXT_HOP``
     - RW
     - 0
     - [15:0] next hop used for bad keys and uncorrectable errors.
   * - 0x0040
     - ``COMMIT``
     - WO
     -
     - Profile form ([31] clear): [5:0] profile, [11:8] tree mask, [16] spill
       flag. Route form ([31] set): [27:24] table, and every other bit,
       the profile, mask and spill flag included, is ignored. B is
       OKAY for a commit that took effect and SLVERR for a refused one.
   * - 0x0044
     - ``COMMIT_STATUS``
     - RO
     - 0
     - [3:0] code of the last commit, [31:16] refused commits (saturating).
   * - 0x0050
     - ``DESC_DATA0``
     - RW
     - 0
     - Staged descriptor bits 31:0.
   * - 0x0054
     - ``DESC_DATA1``
     - RW
     - 0
     - Staged descriptor bits 53:32 in [21:0].
   * - 0x0058
     - ``DESC_WRITE``
     - WO
     -
     - Profile form ([31] clear): [5:0] profile, [9:8] tree. Writes the
       staged descriptor into the shadow bank of (profile, tree) and arms the
       tree. SLVERR if ``profile >= PROFILES`` or ``tree >= TREES``. Route
       form ([31] set): [27:24] table, and every other bit is ignored. Writes
       the staged descriptor into the shadow bank of the route table and arms
       it. SLVERR if the table is not below ``ROUTE_TABLES``. A route
       descriptor names a region of the last pipeline.
   * - 0x0060
     - ``REGION_SELECT``
     - RW
     - 0
     - [6:0] region, [9:8] pipeline, [15:12] memory (0 cut 0, 1 cut 1, 2 to
       7 split 0 to 5, 8 leaf, 9 action).
   * - 0x0064
     - ``REGION_BOUNDS``
     - RW
     - 0x00000001
     - [15:0] first row, [31:16] last row of the selected range. A write is
       checked as in `Regions`_, and its B comes when the check ends.
       SLVERR if refused or if the selection is out of range.
   * - 0x0068
     - ``REGION_STATE``
     - RO
     -
     - [1:0] state of the selected region (0 FREE, 1 ACTIVE, 2 DRAINING),
       [31:16] rows accepted and not yet written.
   * - 0x0080 to 0x00BC
     - ``SPILL_STAGE0`` to ``SPILL_STAGE15``
     - RW
     - 0
     - ``SPILL_STAGEi`` holds bits ``32 i + 31`` to ``32 i`` of the staged
       spill entry.
   * - 0x00C0
     - ``SPILL_LOAD``
     - WO
     -
     - [5:0] entry, [13:8] owner profile. SLVERR and no effect unless the
       entry is below ``SPILL`` and FREE and the owner is below ``PROFILES``.
   * - 0x00C4
     - ``SPILL_DISARM``
     - WO
     -
     - [5:0] entry. Clears its shadow bit. SLVERR if the entry is not below
       ``SPILL``.
   * - 0x00C8
     - ``SPILL_SELECT``
     - RW
     - 0
     - [5:0] entry shown by ``SPILL_STATE``.
   * - 0x00CC
     - ``SPILL_STATE``
     - RO
     -
     - [0] shadow bit, [1] active, [2] draining, [13:8] owner.
   * - 0x0100 + 4p
     - ``DEFAULT_ACTION[p]``
     - RW
     - 0x00000003
     - Staged default action of profile p, made current by the next
       successful commit of p. SLVERR for ``p >= PROFILES``.
   * - 0x0200 + 4n
     - ``COUNTER[n]``
     - RO
     - 0
     - 32-bit wrapping event counters, listed below, for n from 0 to 15.
   * - 0x0300
     - ``SCRUB_CONTROL``
     - RW
     - 0
     - [0] enable, [31:16] interval in cycles between scrub reads of one
       memory (0 acts as 1).
   * - 0x0304
     - ``SCRUB_PASSES``
     - RO
     - 0
     - Completed passes over every row of every memory.
   * - 0x0310
     - ``INJECT``
     - RW
     - 0
     - [6:0] memory ID, [16] flip two bits, [20] lane, [31] armed. Writing 1 to [31]
       arms the injection, which flips bit ``INJECT_POS.POS0`` (and ``POS1``)
       of the stored row in the next image row written to that memory.
       Scrub write-backs never take an injection. [31] clears when the
       image row is sent to the memory. A position beyond the stored row flips nothing, and equal
       positions flip one bit. The flip is made only in the lane's copy of
       the memory. With ``LANES = 1`` [20] reads as zero and is ignored. A
       meter memory ID arms the injection for the next meter write or reset
       command instead (see `Meter errors and sweep`_).
   * - 0x0314
     - ``INJECT_POS``
     - RW
     - 0
     - [9:0] ``POS0``, [25:16] ``POS1``.
   * - 0x0320
     - ``CORR_LAST``
     - RO
     - 0
     - [31] valid, [24] lane, [22:16] memory ID, [15:0] row of the last
       corrected error. A repeat of the same (lane, memory, row) does not
       count again.
   * - 0x0330
     - ``UE_LOG``
     - RO
     - 0
     - Reading pops the oldest uncorrectable-error entry: [31] valid,
       [30] found by the scrubber, [24] lane, [22:16] memory ID, [15:0] row.
   * - 0x0334
     - ``UE_LOG_STATUS``
     - RO
     - 0
     - [3:0] entries held (at most 8), [31:16] entries lost to a full log
       (saturating).
   * - 0x0400
     - ``STATS_CMD``
     - WO
     -
     - [14:0] rule ID. Snapshots and clears that rule's counters. SLVERR if
       the rule ID is not below ``RULES``.
   * - 0x0404
     - ``STATS_STATUS``
     - RO
     - 0
     - [0] busy, [1] a snapshot is held.
   * - 0x0408
     - ``STATS_PACKETS``
     - RO
     - 0
     - Snapshot packet count.
   * - 0x040C
     - ``STATS_BYTES_LO``
     - RO
     - 0
     - Snapshot byte count, bits 31:0.
   * - 0x0410
     - ``STATS_BYTES_HI``
     - RO
     - 0
     - [7:0] snapshot byte count, bits 39:32.
   * - 0x0414
     - ``STATS_FLAGS``
     - RO
     - 0
     - [0] packet counter saturated, [1] byte counter saturated.
   * - 0x0500 + 4p
     - ``ROUTE_SELECT[p]``
     - RW
     - 0
     - Staged route select of profile p: [3:0] IPv4 table, [7] IPv4 enable,
       [11:8] IPv6 table, [15] IPv6 enable. Made current by the next
       successful commit of p. SLVERR and no change for ``p >= PROFILES``,
       or for an enable bit set with its table not below
       ``ROUTE_TABLES``. A table field whose enable bit is clear is stored
       and read back as written, whatever its value.
   * - 0x0600 + 4p
     - ``DEFAULT_NEXT_HOP[p]``
     - RW
     - 0
     - [15:0] staged default next hop of profile p, made current by the next
       successful commit of p. SLVERR for ``p >= PROFILES``.
   * - 0x0700 to 0x09F8
     - Meter registers
     -
     -
     - Listed in `Meter registers`_.

.. list-table:: Counters
   :header-rows: 1

   * - n
     - Counts
   * - 0
     - Keys accepted, one for each lane that is not empty. A read whose
       address handshake is in cycle ``a + 2`` or later shows a key accepted
       in cycle ``a``.
   * - 1
     - Results produced, one for each lane of a result beat that holds a
       result. Counters 1 to 6 and 11 to 15 count a result two cycles after
       it is written into the result queue, which is cycle ``a + 39`` for a
       key accepted in cycle ``a`` (see `Latency`_). A read whose address
       handshake is in ``a + 41`` or later shows it. Under back-pressure these
       counters run ahead of the result port.
   * - 2
     - Results with ``hit``.
   * - 3
     - Results with ``spill_hit``.
   * - 4
     - Results without ``hit`` and without an error flag.
   * - 5
     - Results with ``err_uncorrectable``.
   * - 6
     - Results with ``err_bad_key``.
   * - 7
     - Corrected single-bit errors on key reads and scrub reads.
   * - 8
     - Refused image bursts.
   * - 9
     - Refused commits.
   * - 10
     - Error reports lost in arbitration, one for each report beyond the one
       taken in its cycle.
   * - 11
     - Results with ``route_hit``.
   * - 12
     - Results without ``route_hit`` and without an error flag, including
       the results of keys whose profile does not route.
   * - 13
     - Metered results that are green.
   * - 14
     - Metered results that are yellow.
   * - 15
     - Metered results that are red, dropped or not.

A ``FAIL_ACTION`` or ``FAIL_NEXT_HOP`` write takes effect for every key
accepted in or after the cycle in which its B is first offered. A
``DEFAULT_ACTION``, ``ROUTE_SELECT`` or ``DEFAULT_NEXT_HOP`` write changes only
the staged value.

Memory IDs
~~~~~~~~~~

The memories of pipeline ``p`` have IDs ``16 p + m``: ``m`` is 0 for cut 0,
1 for cut 1, 2 to 7 for split 0 to 5 and 8 plus the column for the leaf
columns. The action memory has ID 0x40, and meter bank b has ID 0x48 + b
(see `Meter errors and sweep`_).

ECC errors and scrubbing
------------------------

A key read reports only the errors of words on the key's path (meter rows
aside, see `Meter errors and sweep`_), and not those of the other slots of its
leaf access or the other words of its action row. A corrected error on a key
read or a scrub read increments counter 7 and updates ``CORR_LAST``, unless
it repeats the (lane, memory, row) already held in ``CORR_LAST``. A corrected
error on a key read queues a repair of its row, which is a scrub read of that
row (below). An uncorrectable error on a key read forces the fail action as in
`Classification`_, and an uncorrectable error found by a key read or the
scrubber is pushed into the 8-entry ``UE_LOG`` and sets
``INT_STATUS.UNCORRECTABLE``. When the log is full, the entry is lost, the loss
count in ``UE_LOG_STATUS`` increments and ``INT_STATUS.LOG_OVERFLOW`` is set.
A scrub read that finds a correctable error writes the corrected row back in
a later free cycle of its memory. The write-back does not depend on the report
being taken. It is dropped if an image row was written to that row in any
cycle after the scrub read, and nothing is written back after an
uncorrectable scrub read.

The scrubber, when enabled, reads every row of every memory in rounds, using
cycles in which no key reads that memory. Round ``n`` reads row ``n mod D`` of
every memory, where ``D`` is that memory's depth, and ends when every memory
has been sent its read. The
reads of a round are sent one per cycle across the block, and each memory has
at most one scrub read or repair outstanding. Rounds start at least one ``SCRUB_CONTROL`` interval
apart, and a round still running at the end of the interval delays the next
one. The round count wraps at the depth of the deepest memory, and
``SCRUB_PASSES`` increments at each wrap, so a pass reads every row of the
deepest memory once and the rows of smaller memories more often. Clearing the
enable stops new rounds, and a round in progress completes. Image rows take
precedence over scrub reads and write-backs, both when they are sent and in
their memory's free cycles, except for the turn after 15 image rows given
under `Image port`_.

At most one error report is taken in each cycle, from the key reads of every
memory, the action read and the scrubber together. An uncorrectable report is
taken ahead of a corrected one, and among reports of the same kind the lowest
memory ID wins. Within one memory, a key read's report is taken ahead of a
scrub report of the same kind, and lane 0's key read ahead of lane 1's. Every
other report of that cycle is lost and adds one to counter 10. A lost report
is not logged, does not count in counter 7 and queues no repair. An
uncorrectable report that is taken but finds the log full counts only in
``UE_LOG_STATUS``, never in counter 10.

A repair reads its row again as a scrub read does. It reports its errors like
a scrub read (``UE_LOG`` [30] set) and writes the row back under the same
rules. Repairs are sent ahead of the reads of a round. At most four repairs
wait at a time. A corrected error that finds the queue full, or its row
already queued, queues nothing and leaves the row to the scrubber.

With ``LANES = 2`` each lane has its own copy of every memory that keys read,
and the lane field of ``CORR_LAST`` and ``UE_LOG`` names the copy. A key read
reports the error of its own lane's copy, and only that lane's key gets the
fail action for an uncorrectable error. A scrub read or a repair reads every
copy of its row, each copy in its own free cycle, and each copy's outcome is
reported with its lane. A corrected copy is written back from that copy's own
corrected row, under the drop rule above for that copy, and a corrected key
read in either lane queues one repair of the row, which scrubs every copy. The
scrub read of a memory is finished, and the next one can be sent, when every
copy has read and, where needed, written back its row. Scrub reports of the
two copies are taken in the order lane 0, lane 1, one in each cycle, and are
never lost to each other in arbitration. The initialization sweep writes every
copy. The two copies of a memory hold the same rows unless an error or an
injection made them differ.

A read of ``UE_LOG`` removes the entry it returns in the cycle after its
address handshake. The removal makes room only from the next cycle, so an
entry that reaches a full log in that cycle is lost.

Writing ``INJECT`` with [31] set arms an injection with the memory ID, the
two-bit flag and the positions that ``INJECT_POS`` holds at that time, and a
later ``INJECT_POS`` write does not change it. Writing ``INJECT`` with [31]
clear disarms it. An ``INJECT`` write takes effect after the cycle in which its
B is first offered. An image row sent to its memory in that cycle still takes
the previous injection, and the new setting stands afterwards. A memory ID that names no
memory of the build stays armed until the next ``INJECT`` write.

Statistics
----------

Each rule ID has a 32-bit packet counter and a 40-bit byte counter. A rule ID
at or above ``RULES`` counts in the counters of ``rule_id mod RULES``. Every
result with ``hit`` adds one packet and the key's ``frame_length`` bytes to the
winning rule's counters. A counter that would pass its maximum stays at the
maximum and sets its saturation flag. A flag that goes from clear to set raises
``INT_STATUS.STATS_SATURATED``, and a hit on a counter whose flag is already
set raises nothing. ``STATS_CMD`` takes a snapshot of one rule's counters and
flags and clears them in one step, so every hit is counted in exactly one
snapshot. ``STATS_STATUS.busy`` is set until the snapshot is held. The
snapshot registers keep their values until the next command's snapshot is
taken, and ``STATS_STATUS`` [1] is clear from that command's start until then.

The counters of rule ``r`` are row ``r`` of the statistics memory, a 1R1W RAM
of ``RULES`` rows of 74 bits that the initialization sweep clears. A row holds:

.. list-table:: Statistics memory row
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - Packet counter
   * - 71:32
     - Byte counter
   * - 72
     - Packet counter saturated
   * - 73
     - Byte counter saturated

With ``LANES = 2`` each lane counts the hits of its own keys in its own copy
of the statistics memory, so the counters of a rule are the sum of two rows.
``STATS_CMD`` takes and clears the rule's row of both copies in the same step.
``STATS_PACKETS`` and the byte count return the sums, each limited to the
counter's maximum, and each flag of ``STATS_FLAGS`` is set when that flag is
set in either copy or the sum is above the maximum. A sum equal to the maximum
sets no flag, as a single counter that reaches its maximum without passing it
does not. A hit that saturates one
copy sets that copy's flag and raises ``INT_STATUS.STATS_SATURATED`` as above.

A ``STATS_CMD`` written before ``STATUS.INIT_DONE`` is set stays busy until the
initialization sweep has cleared the statistics memory, and then snapshots the
cleared row. That sweep clears one row of every copy in each cycle from the end
of reset, so ``STATS_STATUS.busy`` of such a command clears within ``RULES`` +
16 cycles of the end of reset, before or after ``STATUS.INIT_DONE`` is set.

A ``STATS_CMD`` written while an earlier snapshot is still busy is held by the
control port. Its B, and every later write, wait until the earlier snapshot is
held. The command then starts and its B is offered in the next cycle, so
commands execute in order and none is lost.

Meters
------

Every rule ID has a two-rate three-color meter with the color-blind semantics
of the two-rate three-color marker (RFC 2698): a peak bucket and a committed
bucket, each with its own rate and burst size. A result is metered when it has
``hit``, carries no error flag, and the winning rule's action has a nonzero
``rate_class`` n. It is then metered by the meter of its rule under meter
profile n (1 to 15), and ``o_res_tuser`` gives its color. A miss, a bad key,
every fail result and a hit of class 0 are not metered and leave every meter
unchanged, with the one exception given under `Meter errors and sweep`_. The
meter of rule ID ``r`` is row ``r mod RULES`` of the meter memory.

Meter arithmetic
~~~~~~~~~~~~~~~~

All meter quantities are integers. Byte counts are taken modulo 2^W with
W = 32, and a rate is a fixed-point number of bytes per cycle with F = 24
fraction bits.

Each profile k keeps two virtual clocks, the peak clock and the committed
clock. Each clock is an accumulator ``A`` of W + F = 56 bits, and its value in
bytes is ``V = A >> 24`` (the upper 32 bits). Accumulators are defined per
acceptance cycle. They are zero in the first cycle after reset, and

``A(t + 1) = (A(t) + R(t)) mod 2^56``

where ``R(t)`` is the rate in force for keys accepted in cycle t (see
`Meter profiles`_). A key accepted in cycle t uses ``V^P_k(t)`` and
``V^C_k(t)``. The two keys of a beat use the same values.

A meter row holds the class that last wrote it (4 bits) and two finish values
in bytes, the peak finish ``T^P`` and the committed finish ``T^C`` (32 bits
each). For two W-bit values x and y, ``x <= y`` modulo 2^W means
``((y - x) mod 2^W) < 2^31``.

A metered key of class k with frame length n (its ``frame_length``) is
applied to its row as follows, with V, B and the result of each step taken
modulo 2^W:

#. If the row's class is not k, the row is first taken as class k with
   ``T^P = V^P_k(t)`` and ``T^C = V^C_k(t)``, which is a full row.
#. For each bucket, with its finish T, clock V and burst B: the bucket passes
   when ``n <= B`` if ``T <= V``, and when ``T <= V + B - n`` otherwise. A
   passing bucket's new finish is ``V + n`` if ``T <= V`` and ``T + n``
   otherwise.
#. If the peak bucket does not pass, the color is red and neither finish
   changes. Otherwise, if the committed bucket passes, the color is green and
   both finish values take their new values. Otherwise the color is yellow
   and only ``T^P`` takes its new value.
#. The row is written with class k and the finish values of step 3, whatever
   the color.

Note that a frame longer than its burst never passes, and that a row of class
0 with zero finish values (a full row) is full for every class. A rate change
alters only the future advance of its clocks, so a bucket keeps its debt
across a ``METER_APPLY``.

The host sets a rate from a rate in bits per second, ``bps``, and the core
clock frequency ``f`` in hertz, as
``RATE = round(bps * 2^24 / (8 f))``. At 425 MHz, 1 Mb/s is ``RATE = 4,934``
(0.0097 % low) and 400 Gb/s is ``RATE = 1,973,790,118``. The largest rate is
``2^31 - 1``, just under 128 bytes per cycle (435 Gb/s at 425 MHz), and every
rate of 1 Mb/s or more is set within 0.011 %. A burst is a byte count from 0
to ``2^25 - 1`` (32 MiB), so 16 MiB bursts are reached.

A live row stays within half the modulus, so the modulo compares above always
take the right branch. A bucket leads its clock by at most its burst, below
2^25. The meter sweep (below) moves up to its clock every finish value that
lags its class's clock by more than ``2^30``, and it visits every row within
``16 RULES`` cycles plus one cycle for each repair in between, at any load. At
the largest rate a clock advances by less than ``2^26`` bytes in ``16 x 32,768``
cycles, so no finish value lags by more than ``2^30 + 2^26`` before it is
moved, well below 2^31. A sweep that is disabled (``METER_CONTROL``) for
more than ``2^30 / 128 = 8,388,608`` cycles can let a lagging row read as
leading, so the sweep is meant to be disabled only for tests.

Meter results
~~~~~~~~~~~~~

``o_res_tuser`` bits 34:32 carry the meter result:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 32
     - ``metered``
     - The result was metered.
   * - 34:33
     - ``color``
     - 0 green, 1 yellow, 2 red. Zero when ``metered`` is clear.

An unmetered result has both fields zero. The color changes nothing in
``o_res_tdata`` except through red drop: when the profile's ``red_drop`` bit
(in force for the key's acceptance cycle) is set, a red result has verdict 0
(drop) and keeps the rest of the rule's action, its rule ID and its flags.
Counters 13, 14 and 15 count green, yellow and red results, a red result
whether or not it was dropped. A red-dropped result still has ``hit`` and is
counted by the statistics.

Keys are applied to their meters in key order: by acceptance cycle, and
within a beat lane 0 before lane 1. When both keys of a beat are metered by
the same meter, lane 1 is applied to the row that lane 0 left.

Meter profiles
~~~~~~~~~~~~~~

Profiles 1 to 15 each have staged settings in the control registers: the peak
and committed rates, the peak and committed bursts, and ``red_drop``. A write
changes only the staged value. A ``METER_APPLY`` write makes the staged
settings of every profile current for every key accepted in or after the cycle
in which its B is first offered, and the rates then in force enter the clocks
from that cycle on as given above. The B of a ``METER_APPLY`` is offered no
earlier than 40 cycles after the B of the previous one, and within 48 cycles
of its write handshake. All settings reset to zero, so a meter of a profile
that was never applied passes only frames of length 0 (green) and colors every
other frame red.

A read of ``METER_PEAK_CLOCK[k]`` or ``METER_COMMIT_CLOCK[k]`` whose address
handshake is in cycle h returns ``V_k(h - 36)``, the upper 32 bits of the
accumulator, or zero for a cycle before reset ended.

Meter commands
~~~~~~~~~~~~~~

``METER_CMD`` reads, writes or resets the meter of one rule ID. It is executed
as one update in that meter's order, between two keys, at the pipeline's meter
stage. If its B is first offered in cycle b, it is ordered after every key
accepted in or before cycle b - 41 and before every key accepted in or after
cycle b - 39. No key accepted in cycle b - 40 is metered on any meter.

* Read (op 0) loads ``METER_CLASS``, ``METER_PEAK_FINISH`` and
  ``METER_COMMIT_FINISH`` with the row as every update before it left it.
* Write (op 1) writes the row from those three registers.
* Reset (op 2) writes a full row (class 0, both finish values 0).

A command takes its row as a key does (see `Meter errors and sweep`_) and
writes its result to every bank, a read command the row it read. Its place in
the forwarding window is that of a key accepted in cycle b - 40. Only a read
command reports the errors of its read, reading every bank as a sweep step
does.

A ``METER_CMD`` holds the control port: its B, and every later write, wait
until it has executed, which at full load takes at most 64 cycles. A command
written before the meter rows are initialized waits for that. The meter rows
are initialized within ``RULES + 16`` cycles of the end of reset, so the B of
such a command can come before ``STATUS.INIT_DONE`` is set.
SLVERR and no effect for a rule ID not below ``RULES`` or op 3. A read whose
row is uncorrectable rewrites it full, returns the full row, is logged as
found by the scrubber and responds SLVERR.

Meter errors and sweep
~~~~~~~~~~~~~~~~~~~~~~

Each bank row is stored as an extended Hamming codeword as in
`SECDED protection`_. Its data bits are the class in 3:0, ``T^P`` in 35:4,
``T^C`` in 67:36 and, with ``LANES = 2``, the tag in bit 68, so the codeword is
76 bits with one lane and 77 with two. With ``LANES = 1`` there is one bank,
memory ID 0x48. With ``LANES = 2`` there are four banks, bank ``b = 2 w + r``
with memory ID ``0x48 + b``, written by writer lane ``w`` and read by reader
lane ``r``. An error report names the bank's memory ID, the lane ``r`` and the
rule's row.

A key reads its meter row from the memory unless an update of the same meter
is still in flight, in which case it takes that update's row and the outcome
of its own read is ignored. An update is in flight for the keys accepted up to
``METER_WINDOW`` = 5 cycles after it (a metered key, a command or a sweep
step), a queued repair is in flight until its write has landed in every bank,
and a lane-1 key takes lane 0's row when both keys of its beat are metered by
the same meter. A key in lane r that reads the
memory decodes the rows of banks ``(0, r)`` and ``(1, r)``. Only a metered key
that reads the memory reports its errors, each bank its own report:

* A corrected error counts in counter 7 and ``CORR_LAST`` like a key read of
  any other memory, and queues no repair. The corrected row is used.
* An uncorrectable error in any row that the key decodes gives the key the
  fail action with ``err_uncorrectable`` set, not metered, and the fail next
  hop without a route hit. The meter row becomes full (class 0, both finish
  values 0) from that update on. This is the one case in which a fail result
  changes its meter. The error is pushed into ``UE_LOG`` ([30] clear) and sets
  ``INT_STATUS.UNCORRECTABLE``.

A metered key in lane w writes the banks of writer w, except lane 0 when
lane 1 of its beat is metered by the same meter. With ``LANES = 2`` a key that
found an uncorrectable error also queues a repair of its row in one of two
repair entries, lane 0 first when both lanes of a beat fail. A repair takes
the first cycle in which no key is read from the meter memory, counted from
the place of a key accepted five cycles after the failing key, ahead of
commands and the sweep (within 12 cycles at full load, and 8 more for a second
entry). It writes the row as every update before it left it to all four banks
with equal tags. From the failing key's update until the repair's write has
landed, every key, command and sweep step on the row takes the entry's row and
ignores its own read, so a repair never changes a color and a read command on
such a row returns that row with OKAY. A write or reset command up to four
cycles behind the failing key is written again by the repair, and an error
that it injected is then overwritten without a report. A failure that finds
both entries held queues nothing. Its row then keeps its faulty bank, so a
later key in the lane that reads that bank fails again, and a key in the other
lane can take the other writer's older row until a command, the sweep or a
repaired failure rewrites the row. With ``LANES = 1`` the failing key's own
write-back repairs the bank.

The meter sweep runs while ``METER_CONTROL.SWEEP`` is set (the reset value).
It visits one row at a time, in ascending order, in cycles in which no key is
read from the meter memory, with a waiting command taking every second such
cycle. A sweep step reads every bank of its row. If an update of the row is in
flight or a repair entry holds the row, it does nothing. Otherwise it writes the row back to every bank with
equal tags: a corrected bank is counted as above and the corrected row is
written, an uncorrectable bank is logged with [30] set and the full row is
written, and in a row of class k (not 0) each finish value that lags its
clock of profile k by more than ``2^30`` (that is, ``((V - T) mod 2^32)``
above ``2^30`` and below ``2^31``, with the clock that a key accepted in the
step's place would use) is set to that clock, the rest of the row being kept.
Any other row is written unchanged. ``METER_SWEEP`` counts completed passes,
each when the step of the last row is applied. The sweep never changes a
color, because a finish value that it moves was at or behind its clock
already, and a row that it writes full was corrupt.

Error reports of the meter banks enter the arbitration of `ECC errors and
scrubbing`_ like those of any other memory, by memory ID, and a report lost
there counts in counter 10. Writing ``INJECT`` with a meter memory ID arms an
injection into that bank, which flips the bits of ``INJECT_POS`` in that
bank's row written by the next meter write or reset command, and [31] clears
when that command executes. [20] is ignored for meter IDs.

Meter registers
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0700
     - ``METER_CMD``
     - WO
     -
     - [14:0] rule ID, [17:16] op (0 read, 1 write, 2 reset).
   * - 0x0704
     - ``METER_CLASS``
     - RW
     - 0
     - [3:0] row class for a write command, or as read by a read command.
   * - 0x0708
     - ``METER_PEAK_FINISH``
     - RW
     - 0
     - ``T^P`` for a write command, or as read.
   * - 0x070C
     - ``METER_COMMIT_FINISH``
     - RW
     - 0
     - ``T^C`` for a write command, or as read.
   * - 0x0710
     - ``METER_APPLY``
     - WO
     -
     - Any data. Makes the staged profiles current (see `Meter profiles`_).
   * - 0x0714
     - ``METER_CONTROL``
     - RW
     - 0x00000001
     - [0] ``SWEEP``, the meter sweep runs.
   * - 0x0718
     - ``METER_SWEEP``
     - RO
     - 0
     - Completed sweep passes (wrapping).
   * - 0x0800 + 32k
     - ``METER_PEAK_RATE[k]``
     - RW
     - 0
     - [30:0] staged peak rate of profile k, for k from 1 to 15.
   * - 0x0804 + 32k
     - ``METER_COMMIT_RATE[k]``
     - RW
     - 0
     - [30:0] staged committed rate.
   * - 0x0808 + 32k
     - ``METER_PEAK_BURST[k]``
     - RW
     - 0
     - [24:0] staged peak burst in bytes.
   * - 0x080C + 32k
     - ``METER_COMMIT_BURST[k]``
     - RW
     - 0
     - [24:0] staged committed burst in bytes.
   * - 0x0810 + 32k
     - ``METER_PROFILE_CONTROL[k]``
     - RW
     - 0
     - [0] staged ``red_drop``.
   * - 0x0814 + 32k
     - ``METER_PEAK_CLOCK[k]``
     - RO
     - 0
     - Current peak clock in bytes.
   * - 0x0818 + 32k
     - ``METER_COMMIT_CLOCK[k]``
     - RO
     - 0
     - Current committed clock in bytes.

Offsets 0x0800 to 0x081F (profile 0) and 0x081C + 32k are unmapped.

Timing
------

Admission
~~~~~~~~~

A free-running slot counter counts 0 to 7 from reset. No beat is accepted in
slot 7, so at most seven beats are accepted in any eight consecutive cycles. A
beat is accepted only when the number of accepted beats whose result beats have
not yet been taken from the result port is at most L - 2 = 38 before it. The
number is taken at the start of the cycle, so a result beat taken in the same
cycle still counts. A beat whose lanes are all empty is not counted.
``o_key_tready`` is low in slot 7, when the number is above 38, during reset
and until ``STATUS.INIT_DONE`` is set, and high in every other cycle.

Latency
~~~~~~~

The meters take three stages after the action read, so L is 40. A key accepted
in cycle ``a`` reads its action word and meter row in cycles ``a + 34`` to
``a + 36``, is given its profile's clocks and bursts in ``a + 37``, is applied
to its meter in ``a + 38``, and is written into the result queue in
``a + 39``. Its meter row is written back in ``a + 40``, which sets the
forwarding window of ``METER_WINDOW`` = 5 cycles.

L is 40 cycles for every value of ``LANES``. A beat accepted in cycle ``a``
has its result beat offered on the result port in cycle ``a + 40`` if every
result beat ahead of it has been taken by then. Otherwise it is offered in the
cycle after the result beat ahead of it is taken. If the result port was ready
in every cycle from ``a`` to ``a + 40``, the result is taken in cycle
``a + 40``. Back-pressure on the result port stops
admission through the limit above and never changes the result itself.

Commits, descriptor writes and fail action
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The B response of ``COMMIT`` comes within 8 cycles of the write handshake, in
both forms. A key accepted in the commit point's cycle or later sees the new
version.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - An image address handshake for a region that a commit names, in the
       cycle of the ``COMMIT`` write's handshake or in any later cycle before
       the commit point
     - The commit is refused with ROWS_PENDING and the image write is
       accepted. An address handshake at or after the commit point finds the
       region ACTIVE and is refused. An earlier handshake refuses the commit
       only if one of its rows is still unwritten when the commit is
       evaluated.
   * - A held image write and the drain of its region
     - The address is checked again from the first cycle in which the region
       reads FREE, and its handshake comes one cycle later at the earliest.
       It is accepted if it passes.
   * - An image write to a region retired by a commit, in the cycle after the
       commit point or later
     - Held, as for any DRAINING region. This holds from the commit point's
       own cycle on.
   * - A held image write and a commit naming its region, evaluated in any
       cycle from the first in which the region reads FREE up to the write's
       address handshake
     - The write is accepted and the commit is refused with ROWS_PENDING.
   * - A ``REGION_BOUNDS`` write and an image burst to the same region whose
       address handshake comes in any cycle from the bounds write's handshake
       up to its B
     - Either the bounds write is refused and the burst is checked against
       the old bounds, or the bounds write takes effect and the burst is
       checked against the new bounds. Which one happens is free, but a burst
       accepted under the old bounds always refuses the bounds write, so no
       row is written outside the bounds that its region holds.
   * - A scrub or repair write-back and an image row on the same row
     - The image row wins. A write-back whose read came before the image row is
       dropped.
   * - A statistics snapshot and a hit on the same rule
     - The hit is counted either in the snapshot or in the counters that
       remain, never in both and never in neither. A hit whose result is
       written into the result queue in or before the cycle of the
       ``STATS_CMD`` write handshake is in this snapshot or an earlier one,
       and one written after a read that follows the command's B has shown
       ``STATS_STATUS.busy`` clear is not. The order is free only between the
       two.
   * - A spill load and a commit
     - Executed in control-port order. A load after the commit acts on the
       next version.
   * - A key and a commit of its profile in the same cycle
     - The key sees the new version.
   * - A beat with keys in two lanes and a commit, a route commit or a spill
       load, in any cycle
     - Both keys see the same version of every profile and table: the new
       one if the beat is accepted in or after the commit point's cycle,
       whatever their profiles and lanes.
   * - A statistics snapshot and hits on the same rule in both lanes
     - Each hit is counted either in the snapshot or in the counters that
       remain, never in both and never in neither. The bounds of the row above
       apply to each hit.
   * - An image row and a scrub write-back on the same row, with the copies
       free in different cycles
     - Decided in each copy alone by the rule above, so one copy can drop its
       write-back while the other writes it before the image row. Both copies
       end with the image row.
   * - A descriptor write, disarm or default-action write just after a commit
     - Executed no earlier than two cycles after the commit's B is first
       offered. It acts on the next version.
   * - A ``FAIL_ACTION`` or ``FAIL_NEXT_HOP`` write and a key in the same
       cycle as its B
     - The key uses the new value.
   * - A route commit and a key of any profile that selects the table, in the
       same cycle
     - The key sees the new table.
   * - A profile commit and a route commit issued back to back, in either
       order
     - Each takes effect at its own commit point. A key sees the profile
       version and the table version current in its acceptance cycle.
   * - An image address handshake for the region that a route commit names,
       in the cycle of the ``COMMIT`` write's handshake or later before the
       commit point
     - As for a profile commit: the commit is refused with ROWS_PENDING.
   * - A write of 1 to an ``INT_STATUS`` bit and an event that sets the same
       bit, in the cycle of the write's address handshake
     - The bit stays set.
   * - A key and a ``METER_CMD`` on the same meter
     - Ordered by the command's B as in `Meter commands`_. A key accepted in
       or before cycle b - 41 is applied before the command, one accepted in
       or after b - 39 after it.
   * - A key and a ``METER_APPLY``, in any cycle
     - A key accepted in or after the cycle in which the apply's B is first
       offered uses the new settings and clock rates, an earlier key the old.
   * - Two ``METER_APPLY`` writes back to back
     - The second's B waits until at least 40 cycles after the first's B. Each
       applies at its own B.
   * - A key and the meter sweep on the same meter
     - The order is free and never changes a color. A sweep step whose row
       has an update in flight writes nothing.
   * - A commit that changes a rule's ``rate_class`` and keys on that rule
     - Each key uses the class of the version current at its acceptance. The
       first key of the new class finds the row full (step 1 of `Meter
       arithmetic`_), also when it follows a key of the old class, a sweep
       step or a reset command on that row in any cycle.
   * - Both keys of a beat metered by one meter
     - Lane 0 is applied first and lane 1 to the row that lane 0 left. If
       only one of them is metered, only that one is applied.
   * - An uncorrectable meter read and keys on the same meter within
       ``METER_WINDOW`` cycles after it
     - Only the first key fails and is logged. The later keys take the full
       row by forwarding and are metered on it.

Reset
-----

The block has one clock domain and one reset, so a reset always resets
everything. While ``i_rst_n`` is low every ready output is low, and every valid
output is low from the first clock edge at which reset is sampled low. A reset
discards every key and result in flight and every image write in progress (no B
is sent for it). It clears every descriptor and select bit, makes every region
FREE with empty bounds, makes every spill entry FREE with no shadow bit,
clears every route descriptor and route select, and returns every register to
its reset value.

After reset the block writes every row of every memory with zero (valid check
bits, no valid leaf slot), clears every statistics counter and writes every
meter row of every bank full (class 0, both finish values 0). The meter
clocks and every meter setting are zero. This initialization takes one cycle
per row of the deepest memory, the statistics and meter memories included,
which is the larger of ``2 S`` and ``RULES`` (32,768 cycles at the default
parameters). The key port and the image port accept nothing until it ends,
which is shown by ``STATUS.INIT_DONE``. A read of ``STATUS`` whose address
handshake is that many cycles or more after the first cycle in which
``i_rst_n`` is high shows ``INIT_DONE`` set. The control port takes a write or
a read presented in the first cycle in which ``i_rst_n`` is high in that
cycle. A key accepted right after initialization, with no commit yet, gets
the reset default action with ``hit`` clear, and next hop 0 with
``route_hit`` clear.
