"""Transaction-level reference model of the classifier.

Results come from a plain linear search over the rule-set version of the
key's profile that is current in the key's acceptance cycle, and route
results from a linear search over the route table that the profile selects
for the key's family in that cycle. Cycles are the testbench's clock count:
a commit of either form is registered at its commit point (the cycle in
which its B is first offered) and a FAIL_ACTION or FAIL_NEXT_HOP write at the
cycle its B is first offered. All of them act on keys accepted in that cycle
or later.

``classify`` gives a key's result without its meter. ``beat`` gives the
results of accepted beats, which must come in acceptance order, with their
meters applied (see metering.Meters).
"""

from __future__ import annotations

import bisect
from dataclasses import dataclass, field, replace

from .builder import TreeImage, normalize_routes, normalize_rules
from .errors import ModelError
from .fields import (
    NEXT_HOP_MAX,
    NO_ROUTES,
    RESET_ACTION,
    VERDICT_DROP,
    Action,
    Result,
    RouteSelect,
    Rule,
    prefix_mask,
)
from .geometry import MEMORY_ID_ACTION, Geometry
from .meter import RED, MeterRow
from .metering import FAIL, Meters, Open
from .walker import walk

LATENCY = 40

SPILL_FREE = "FREE"
SPILL_ACTIVE = "ACTIVE"
SPILL_DRAINING = "DRAINING"


@dataclass(frozen=True)
class TreeVersion:
    """The rules of one committed tree; ``image`` is kept for error paths.
    ``valid`` is the valid bit of the tree's descriptor."""

    entries: tuple = ()
    image: TreeImage | None = None
    valid: bool = False


EMPTY_TREE = TreeVersion()


@dataclass(frozen=True)
class Version:
    cycle: int
    trees: tuple
    spill: tuple
    default_action: Action
    search: tuple = field(repr=False, default=())
    route_select: RouteSelect = NO_ROUTES
    default_next_hop: int = 0


@dataclass(frozen=True)
class RouteVersion:
    """One committed version of a route table: (Rule, next hop) entries."""

    cycle: int
    entries: tuple = ()
    image: TreeImage | None = None
    valid: bool = False
    search: tuple = field(repr=False, default=())


def _compile(rule):
    src_mask = prefix_mask(rule.src_len)
    dst_mask = prefix_mask(rule.dst_len)
    return (
        src_mask,
        rule.src_value & src_mask,
        dst_mask,
        rule.dst_value & dst_mask,
        rule.src_port_lo,
        rule.src_port_hi,
        rule.dst_port_lo,
        rule.dst_port_hi,
        rule.length_lo,
        rule.length_hi,
        rule.proto_mask,
        rule.proto_value & rule.proto_mask,
        rule.vlan_mask,
        rule.vlan_value & rule.vlan_mask,
        rule.dscp_mask,
        rule.dscp_value & rule.dscp_mask,
        rule.flags_mask,
        rule.flags_value & rule.flags_mask,
        rule.ingress_mask,
        rule.ingress_value & rule.ingress_mask,
    )


def _first_match(items, key):
    """First item of a winner-ordered search list whose rule matches ``key``."""
    src = key.src_mapped
    dst = key.dst_mapped
    src_port = key.src_port
    dst_port = key.dst_port
    length = key.frame_length
    protocol = key.protocol
    vlan = key.vlan
    dscp = key.dscp
    flags = key.tcp_flags
    ingress = key.ingress_port
    # the match is written out in the loop, because a call per rule costs a third
    # of the model's time
    for item in items:
        (
            src_mask, src_value, dst_mask, dst_value,
            src_port_lo, src_port_hi, dst_port_lo, dst_port_hi, length_lo, length_hi,
            proto_mask, proto_value, vlan_mask, vlan_value, dscp_mask, dscp_value,
            flags_mask, flags_value, ingress_mask, ingress_value,
        ) = item[1]
        if (
            src & src_mask == src_value
            and dst & dst_mask == dst_value
            and src_port_lo <= src_port <= src_port_hi
            and dst_port_lo <= dst_port <= dst_port_hi
            and length_lo <= length <= length_hi
            and protocol & proto_mask == proto_value
            and vlan & vlan_mask == vlan_value
            and dscp & dscp_mask == dscp_value
            and flags & flags_mask == flags_value
            and ingress & ingress_mask == ingress_value
        ):
            return item
    return None


def _route_list(entries):
    """Route entries in winner order: (priority, route ID)."""
    items = [(rule.rank, _compile(rule), rule, hop) for rule, hop in entries]
    items.sort(key=lambda item: item[0])
    return tuple(items)


def _check_route_ties(entries):
    seen = {}
    for rule, hop in entries:
        other = seen.setdefault(rule.rank, hop)
        if other != hop:
            raise ModelError(
                f"route entries with priority {rule.priority} and rule ID {rule.rule_id} "
                "carry different next hops"
            )


def _search_list(trees, spill):
    """Every rule of a version in winner order: (priority, rule ID), spill first on a tie."""
    items = []
    for rule, action in spill:
        items.append(((rule.priority, rule.rule_id, 0), _compile(rule), rule, action, True))
    for tree in trees:
        for rule, action in tree.entries:
            items.append(((rule.priority, rule.rule_id, 1), _compile(rule), rule, action, False))
    items.sort(key=lambda item: item[0])
    return tuple(items)


def _check_ties(trees, spill):
    seen = {}
    for tree in trees:
        for rule, action in tree.entries:
            other = seen.setdefault(rule.rank, action)
            if other != action:
                raise ModelError(
                    f"tree rules with priority {rule.priority} and rule ID {rule.rule_id} "
                    "carry different actions"
                )
    seen = {}
    for rule, action in spill:
        other = seen.setdefault(rule.rank, (rule, action))
        if other != (rule, action):
            raise ModelError(
                f"two spill entries with priority {rule.priority} and rule ID {rule.rule_id} differ; "
                "which one wins is not specified"
            )


class SpillBank:
    """Entry states of the spill bank as the Spill bank section gives them.

    A DRAINING entry is certainly FREE from LATENCY cycles after the commit
    point that retired it. Before that its state is not fixed by the
    specification, so ``load`` answers None there.
    """

    def __init__(self, size):
        self.size = size
        self.entries = [None] * size
        self.owner = [0] * size
        self.shadow = [False] * size
        self.active = [False] * size
        self.retired = [None] * size

    def state(self, entry, cycle):
        if self.active[entry]:
            return SPILL_ACTIVE
        retired = self.retired[entry]
        if retired is not None and cycle < retired + LATENCY:
            return SPILL_DRAINING
        return SPILL_FREE

    def load(self, entry, rule, action, owner, cycle, profiles):
        """SPILL_LOAD at ``cycle``: True if it is accepted, False if refused,
        None if the entry may still be draining. Only an accepted load changes
        the model, so call ``force_load`` when the block accepted a load that
        the model could not decide."""
        if not 0 <= entry < self.size or not 0 <= owner < profiles:
            return False
        state = self.state(entry, cycle)
        if state == SPILL_ACTIVE:
            return False
        retired = self.retired[entry]
        if retired is not None and cycle < retired + LATENCY:
            return None
        self.force_load(entry, rule, action, owner)
        return True

    def force_load(self, entry, rule, action, owner):
        if self.active[entry]:
            raise ModelError(f"spill entry {entry} is active and cannot be loaded")
        self.entries[entry] = (rule, action)
        self.owner[entry] = owner
        self.shadow[entry] = True
        self.retired[entry] = None

    def disarm(self, entry):
        if not 0 <= entry < self.size:
            return False
        self.shadow[entry] = False
        return True

    def commit(self, profile, cycle):
        """Applies a commit of ``profile`` with the spill flag; returns its active set."""
        for entry in range(self.size):
            if self.owner[entry] != profile or self.entries[entry] is None:
                continue
            if self.active[entry] and not self.shadow[entry]:
                self.retired[entry] = cycle
            self.active[entry] = self.shadow[entry]
        return self.active_set(profile)

    def active_set(self, profile):
        return [
            self.entries[entry]
            for entry in range(self.size)
            if self.active[entry] and self.owner[entry] == profile
        ]

    def reset(self):
        self.__init__(self.size)


class Statistics:
    """Per-rule packet and byte counters with saturation flags, one copy per lane.

    Each lane counts the hits of its own keys. A snapshot takes and clears the
    rule's row of every copy and returns the sums, each limited to the counter's
    maximum. With one lane that is the row itself. With more, a flag is set when
    it is set in any copy or the sum is above the maximum.
    """

    PACKET_MAX = (1 << 32) - 1
    BYTE_MAX = (1 << 40) - 1

    def __init__(self, lanes=1):
        self.lanes = lanes
        self.copies = [{} for _ in range(lanes)]

    @property
    def counters(self):
        """Rows by rule ID: the row itself with one lane, the summed snapshot
        values otherwise (a copy that a caller may change only with one lane)."""
        if self.lanes == 1:
            return self.copies[0]
        rules = set()
        for copy in self.copies:
            rules.update(copy)
        return {rule_id: self.peek(rule_id) for rule_id in rules}

    def row(self, rule_id, lane):
        return self.copies[lane].get(rule_id, (0, 0, False, False))

    def count(self, result, frame_length, lane=0):
        if not result.hit:
            return
        packets, octets, packet_flag, byte_flag = self.row(result.rule_id, lane)
        if packets + 1 > self.PACKET_MAX:
            packet_flag = True
        else:
            packets += 1
        if octets + frame_length > self.BYTE_MAX:
            octets, byte_flag = self.BYTE_MAX, True
        else:
            octets += frame_length
        self.copies[lane][result.rule_id] = (packets, octets, packet_flag, byte_flag)

    def preload(self, rule_id, packets, octets, lane=0):
        """Counters that a test placed in one copy of the block's statistics memory."""
        if not (0 <= packets <= self.PACKET_MAX and 0 <= octets <= self.BYTE_MAX):
            raise ModelError(f"preload of rule {rule_id} past the counter widths")
        if not 0 <= lane < self.lanes:
            raise ModelError(f"lane {lane} is not below LANES")
        self.copies[lane][rule_id] = (packets, octets, False, False)

    def peek(self, rule_id):
        """What a snapshot of the rule would return now, without clearing it."""
        rows = [self.row(rule_id, lane) for lane in range(self.lanes)]
        if self.lanes == 1:
            return rows[0]
        packets = sum(row[0] for row in rows)
        octets = sum(row[1] for row in rows)
        packet_flag = any(row[2] for row in rows) or packets > self.PACKET_MAX
        byte_flag = any(row[3] for row in rows) or octets > self.BYTE_MAX
        return (
            min(packets, self.PACKET_MAX),
            min(octets, self.BYTE_MAX),
            packet_flag,
            byte_flag,
        )

    def snapshot(self, rule_id):
        """(packets, bytes, packet saturated, bytes saturated), then clears every copy."""
        values = self.peek(rule_id)
        for copy in self.copies:
            copy.pop(rule_id, None)
        return values


class RefModel:
    """Keeps every committed version of every profile and classifies keys.

    Trees are passed to ``commit`` as TreeImages, lists of (Rule, Action)
    pairs, or lists of Rules whose actions come from the ``actions`` argument
    or an earlier commit of the profile.
    """

    def __init__(
        self,
        profiles=16,
        trees=4,
        leaf_size=8,
        rules=32768,
        spill=64,
        regions=None,
        route_tables=4,
        lanes=1,
    ):
        self.geometry = Geometry(
            profiles, trees, leaf_size, rules, spill, regions, route_tables, lanes
        )
        self.lanes = lanes
        self.profiles = profiles
        self.trees = trees
        self.route_tables = route_tables
        self.last_pipeline = trees - 1
        self.spill_bank = SpillBank(spill)
        self.statistics = Statistics(lanes)
        self.meters = Meters(rules, lanes)
        self.meter_outcomes = {}
        self.reset(0)

    # state changes

    def reset(self, cycle):
        """Block reset: every key accepted from ``cycle`` on sees the reset state."""
        empty = Version(cycle, (EMPTY_TREE,) * self.trees, (), RESET_ACTION, ())
        self.versions = [[empty] for _ in range(self.profiles)]
        self.cycles = [[cycle] for _ in range(self.profiles)]
        self.fail_actions = [(cycle, RESET_ACTION)]
        self.staged_default = [RESET_ACTION] * self.profiles
        self.staged_route_select = [NO_ROUTES] * self.profiles
        self.staged_next_hop = [0] * self.profiles
        self.fail_next_hops = [(cycle, 0)]
        self.route_versions = [[RouteVersion(cycle)] for _ in range(self.route_tables)]
        self.route_cycles = [[cycle] for _ in range(self.route_tables)]
        self.actions = [{} for _ in range(self.profiles)]
        self.marks = {}
        self.spill_bank.reset()
        self.statistics = Statistics(self.lanes)
        self.meters.reset(cycle)

    def stage_default_action(self, profile, action):
        """A DEFAULT_ACTION write: staged only, current at the next commit of the profile."""
        self.staged_default[profile] = action

    def set_fail_action(self, action, cycle):
        if cycle < self.fail_actions[-1][0]:
            raise ModelError("fail action changes must come in cycle order")
        self.fail_actions.append((cycle, action))

    def stage_route_select(self, profile, ipv4_table=None, ipv6_table=None, select=None):
        """A ROUTE_SELECT write: staged only, current at the next commit of the profile.

        Give the table of each family, None leaving its enable clear, or a
        RouteSelect as ``select``.
        """
        if not 0 <= profile < self.profiles:
            raise ModelError(f"profile {profile} is not below PROFILES")
        if select is None:
            select = RouteSelect.tables(ipv4_table, ipv6_table)
        self._check_select(select)
        self.staged_route_select[profile] = select

    def _check_select(self, select):
        for table in (select.table(True), select.table(False)):
            if table is not None and not 0 <= table < self.route_tables:
                raise ModelError(f"route table {table} is not below ROUTE_TABLES")

    def stage_default_next_hop(self, profile, hop):
        """A DEFAULT_NEXT_HOP write: staged only, current at the next commit of the profile."""
        if not 0 <= profile < self.profiles:
            raise ModelError(f"profile {profile} is not below PROFILES")
        if not 0 <= hop <= NEXT_HOP_MAX:
            raise ModelError(f"next hop {hop:#x} does not fit 16 bits")
        self.staged_next_hop[profile] = hop

    def set_fail_next_hop(self, hop, cycle):
        if cycle < self.fail_next_hops[-1][0]:
            raise ModelError("fail next hop changes must come in cycle order")
        if not 0 <= hop <= NEXT_HOP_MAX:
            raise ModelError(f"next hop {hop:#x} does not fit 16 bits")
        self.fail_next_hops.append((cycle, hop))

    def commit(
        self,
        profile,
        cycle,
        trees=None,
        actions=None,
        spill=None,
        default_action=None,
        spill_flag=False,
        route_select=None,
        default_next_hop=None,
    ):
        """Registers a successful commit of ``profile`` at its commit point ``cycle``.

        ``trees`` maps tree index to a TreeImage, a list of rules, [] for an
        empty or invalid tree, or None to leave the tree unchanged. ``spill``
        is the profile's new list of active (Rule, Action) entries, or None to
        leave it unchanged. With ``spill_flag`` the active set is taken from
        ``spill_bank`` instead. ``default_action``, ``route_select`` (a
        RouteSelect) and ``default_next_hop`` replace the staged values before
        the commit takes them. A version whose route select enables a table
        and whose last-pipeline tree is valid is refused by the block
        (ROUTE_CONFLICT), so the model refuses it too.
        """
        if not 0 <= profile < self.profiles:
            raise ModelError(f"profile {profile} is not below PROFILES")
        current = self.versions[profile][-1]
        if cycle < current.cycle:
            raise ModelError(f"commit at cycle {cycle} comes before the last one at {current.cycle}")
        if actions:
            self.actions[profile].update(actions)
        if default_action is not None:
            self.staged_default[profile] = default_action
        select = self.staged_route_select[profile] if route_select is None else route_select
        self._check_select(select)

        new_trees = list(current.trees)
        for index, tree in (trees or {}).items():
            if not 0 <= index < self.trees:
                raise ModelError(f"tree {index} is not below TREES")
            if tree is None:
                continue
            new_trees[index] = self._tree_version(profile, tree)

        if select.routes and new_trees[self.last_pipeline].valid:
            raise ModelError(
                f"commit of profile {profile} would leave a route select and a valid tree in "
                f"pipeline {self.last_pipeline} current together"
            )

        if spill_flag and spill is not None:
            raise ModelError("give either a spill list or the spill flag")
        if spill_flag:
            new_spill = tuple(self.spill_bank.commit(profile, cycle))
        elif spill is not None:
            new_spill = tuple(normalize_rules(spill))
        else:
            new_spill = current.spill

        self.staged_route_select[profile] = select
        if default_next_hop is not None:
            self.stage_default_next_hop(profile, default_next_hop)

        _check_ties(new_trees, new_spill)
        version = Version(
            cycle,
            tuple(new_trees),
            new_spill,
            self.staged_default[profile],
            _search_list(new_trees, new_spill),
            select,
            self.staged_next_hop[profile],
        )
        self.versions[profile].append(version)
        self.cycles[profile].append(cycle)
        return version

    def _tree_version(self, profile, tree):
        if isinstance(tree, TreeImage):
            if tree.routes:
                raise ModelError(f"a route table image is committed as a tree of profile {profile}")
            if not tree.descriptor.valid:
                return EMPTY_TREE
            return TreeVersion(tuple(tree.rules), tree, True)
        pairs = tuple(normalize_rules(tree, self.actions[profile]))
        return TreeVersion(pairs, None, bool(pairs))

    def route_commit(self, table, cycle, entries=None):
        """Registers a successful route commit of ``table`` at its commit point ``cycle``.

        ``entries`` is a route TreeImage (see ``builder.build_route_table``),
        a list of (Rule, next hop) pairs, or [] or None for an invalid
        descriptor, which gives every key a route miss.
        """
        if not 0 <= table < self.route_tables:
            raise ModelError(f"route table {table} is not below ROUTE_TABLES")
        current = self.route_versions[table][-1]
        if cycle < current.cycle:
            raise ModelError(f"route commit at cycle {cycle} comes before the last one at {current.cycle}")
        if isinstance(entries, TreeImage):
            if not entries.routes:
                raise ModelError(f"an image of rules is committed as route table {table}")
            if entries.descriptor.valid:
                pairs = tuple(entries.rules)
                version = RouteVersion(cycle, pairs, entries, True, _route_list(pairs))
            else:
                version = RouteVersion(cycle)
        else:
            pairs = tuple(normalize_routes(entries or []))
            version = RouteVersion(cycle, pairs, None, bool(pairs), _route_list(pairs))
        _check_route_ties(version.entries)
        self.route_versions[table].append(version)
        self.route_cycles[table].append(cycle)
        return version

    # uncorrectable errors

    def mark_uncorrectable(self, memory_id, row, from_cycle, word=None, lane=None):
        """Marks a stored row as uncorrectable for keys accepted from ``from_cycle`` on.

        For the action memory ``word`` narrows the mark to one action word.
        ``lane`` narrows it to that lane's copy of the memory; None marks every copy.
        """
        self.marks.setdefault((memory_id, row), []).append([from_cycle, None, word, lane])

    def clear_uncorrectable(self, memory_id, row, cycle, lane=None):
        """The row was rewritten: keys accepted from ``cycle`` on read it cleanly.
        ``lane`` limits that to one copy."""
        for mark in self.marks.get((memory_id, row), []):
            if mark[1] is None and (lane is None or mark[3] in (None, lane)):
                if lane is not None and mark[3] is None:
                    # the other copies keep their error
                    for other in range(self.lanes):
                        if other != lane:
                            self.marks[(memory_id, row)].append([mark[0], None, mark[2], other])
                mark[1] = cycle

    def _marked(self, memory_id, row, cycle, word=None, lane=0):
        for start, end, marked_word, marked_lane in self.marks.get((memory_id, row), ()):
            if start <= cycle and (end is None or cycle < end):
                if marked_lane is not None and marked_lane != lane:
                    continue
                if word is None or marked_word is None or marked_word == word:
                    return True
        return False

    # queries

    def version(self, profile, cycle):
        """The version of ``profile`` current for a key accepted in ``cycle``."""
        index = bisect.bisect_right(self.cycles[profile], cycle) - 1
        if index < 0:
            raise ModelError(f"cycle {cycle} is before the model's reset")
        return self.versions[profile][index]

    def fail_action(self, cycle):
        index = bisect.bisect_right([start for start, _ in self.fail_actions], cycle) - 1
        if index < 0:
            raise ModelError(f"cycle {cycle} is before the model's reset")
        return self.fail_actions[index][1]

    def fail_next_hop(self, cycle):
        index = bisect.bisect_right([start for start, _ in self.fail_next_hops], cycle) - 1
        if index < 0:
            raise ModelError(f"cycle {cycle} is before the model's reset")
        return self.fail_next_hops[index][1]

    def route_version(self, table, cycle):
        """The version of route table ``table`` current for a key accepted in ``cycle``."""
        index = bisect.bisect_right(self.route_cycles[table], cycle) - 1
        if index < 0:
            raise ModelError(f"cycle {cycle} is before the model's reset")
        return self.route_versions[table][index]

    def route_table(self, key, accept_cycle):
        """The route table that the key's profile selects for its family, or None."""
        if not 0 <= key.profile < self.profiles:
            return None
        return self.version(key.profile, accept_cycle).route_select.table(key.ipv4)

    def search(self, key, accept_cycle):
        """Best matching (rule, action, is_spill) by linear search, or None."""
        version = self.version(key.profile, accept_cycle)
        found = _first_match(version.search, key)
        if found is None:
            return None
        _, _, rule, action, is_spill = found
        return rule, action, is_spill

    def route_search(self, key, accept_cycle):
        """Winning (route entry, next hop) by linear search over the key's table, or None."""
        table = self.route_table(key, accept_cycle)
        if table is None:
            return None
        found = _first_match(self.route_version(table, accept_cycle).search, key)
        if found is None:
            return None
        return found[2], found[3]

    def route_walk(self, key, accept_cycle):
        """Walk of the key's route table, or None when the key walks no table
        image in the last pipeline."""
        table = self.route_table(key, accept_cycle)
        if table is None:
            return None
        route = self.route_version(table, accept_cycle)
        if route.image is None:
            return None
        return walk(route.image, key, strict=False)

    def walks(self, key, accept_cycle):
        """Walk of the key in every tree of its version that was committed with
        a TreeImage, and of its route table, by tree pipeline."""
        if not 0 <= key.profile < self.profiles:
            return {}
        version = self.version(key.profile, accept_cycle)
        walks = {
            pipeline: walk(tree.image, key, strict=False)
            for pipeline, tree in enumerate(version.trees)
            if tree.image is not None
        }
        if version.route_select.routes:
            walks.pop(self.last_pipeline, None)
            route = self.route_walk(key, accept_cycle)
            if route is not None:
                walks[self.last_pipeline] = route
        return walks

    def path(self, key, accept_cycle, pipelines=None):
        """Reads of the key's lookup: a list of (memory ID, row) over the trees,
        and the (memory ID, row, word) of the action read, or None when no tree
        rule wins. ``pipelines`` limits the walk to some tree pipelines. Every
        walked tree needs the TreeImage it was committed with."""
        version = self.version(key.profile, accept_cycle)
        best = self.search(key, accept_cycle)
        reads = []
        action_reads = set()
        for pipeline, tree in enumerate(version.trees):
            if pipelines is not None and pipeline not in pipelines:
                continue
            if pipeline == self.last_pipeline and version.route_select.routes:
                reads.extend(self._route_reads(key, accept_cycle))
                continue
            if not tree.entries and tree.image is None:
                continue
            if tree.image is None:
                raise ModelError(f"tree {pipeline} of profile {key.profile} was committed without an image")
            walked = walk(tree.image, key, strict=False)
            reads.extend(walked.reads)
            if best is not None and not best[2] and walked.hit and walked.rule.rank == best[0].rank:
                action_reads.add(walked.action_read(self.geometry))
        if len(action_reads) > 1:
            raise ModelError(
                f"rule {best[0].rule_id} wins in several trees with different action words; "
                "which one is read is not specified"
            )
        return reads, (action_reads.pop() if action_reads else None)

    def _route_reads(self, key, accept_cycle):
        table = self.route_table(key, accept_cycle)
        if table is None:
            return []
        route = self.route_version(table, accept_cycle)
        if not route.valid:
            return []
        if route.image is None:
            raise ModelError(f"route table {table} was committed without an image")
        return walk(route.image, key, strict=False).reads

    def reads(self, key, accept_cycle, memory_id, row, word=None):
        """True when the key's path reads (memory ID, row), or one action word of it."""
        if memory_id == MEMORY_ID_ACTION:
            action_read = self.path(key, accept_cycle)[1]
            if action_read is None or action_read[:2] != (memory_id, row):
                return False
            return word is None or action_read[2] == word
        tree_reads = self.path(key, accept_cycle, pipelines={memory_id // 16})[0]
        return (memory_id, row) in tree_reads

    def _uncorrectable(self, key, accept_cycle, lane=0):
        active = [
            (memory_id, row)
            for (memory_id, row), marks in self.marks.items()
            if any(
                start <= accept_cycle
                and (end is None or accept_cycle < end)
                and marked_lane in (None, lane)
                for start, end, _, marked_lane in marks
            )
        ]
        if not active:
            return False
        if any(memory_id == MEMORY_ID_ACTION for memory_id, _ in active):
            pipelines = None
        else:
            pipelines = {memory_id // 16 for memory_id, _ in active}
        tree_reads, action_read = self.path(key, accept_cycle, pipelines)
        for memory_id, row in tree_reads:
            if self._marked(memory_id, row, accept_cycle, lane=lane):
                return True
        if action_read is not None:
            memory_id, row, word = action_read
            return self._marked(memory_id, row, accept_cycle, word, lane)
        return False

    def classify(self, key, accept_cycle, lane=0, malformed=False):
        """Expected Result of ``key`` accepted in ``accept_cycle`` in ``lane``, route
        fields included. A ``malformed`` key (its lane's TKEEP bits mixed) is a bad
        key whatever its profile, with the tag of its TDATA."""
        if malformed or not 0 <= key.profile < self.profiles:
            return Result(
                tag=key.tag,
                err_bad_key=1,
                action=self.fail_action(accept_cycle),
                next_hop=self.fail_next_hop(accept_cycle),
            )
        if self._uncorrectable(key, accept_cycle, lane):
            return Result(
                tag=key.tag,
                err_uncorrectable=1,
                action=self.fail_action(accept_cycle),
                next_hop=self.fail_next_hop(accept_cycle),
            )
        version = self.version(key.profile, accept_cycle)
        table = version.route_select.table(key.ipv4)
        route = None
        if table is not None:
            route = _first_match(self.route_version(table, accept_cycle).search, key)
        if route is None:
            routing = {"next_hop": version.default_next_hop}
        else:
            routing = {"next_hop": route[3], "route_id": route[2].rule_id, "route_hit": 1}
        best = _first_match(version.search, key)
        if best is None:
            return Result(tag=key.tag, action=version.default_action, **routing)
        _, _, rule, action, is_spill = best
        return Result(
            tag=key.tag, rule_id=rule.rule_id, hit=1, spill_hit=int(is_spill), action=action, **routing
        )

    # meters

    def beat(self, cycle, lanes, choices=False):
        """Results of one accepted beat, metered in key order. ``lanes`` holds,
        by lane, a Key, (Key, True) for a malformed key, or None for an empty
        lane. Beats must be given in acceptance order, each once, and a meter
        command before every beat it precedes. ``meter_outcomes`` keeps the
        meter, the class and the color (or FAIL) of each metered lane of the
        last beat.

        A lane whose meter outcome the specification leaves open raises
        ModelError, or with ``choices`` gives a tuple of the Results it may
        have, and its outcome in ``meter_outcomes`` is an Open to pass to
        ``meter_observe`` with the outcome the block gave."""
        results = [None] * len(lanes)
        candidates = []
        for lane, item in enumerate(lanes):
            if item is None:
                continue
            key, malformed = item if isinstance(item, tuple) else (item, False)
            result = self.classify(key, cycle, lane, malformed)
            results[lane] = result
            if result.hit and not result.err_uncorrectable and result.action.rate_class:
                candidates.append((lane, result.rule_id, result.action.rate_class, key.frame_length))
        self.meter_outcomes = {}
        if all(result is None for result in results):
            return results
        outcomes = self.meters.beat(cycle, candidates)
        for lane, rule_id, rate_class, _ in candidates:
            self.meter_outcomes[lane] = (rule_id % self.geometry.rules, rate_class, outcomes[lane])
        for lane, outcome in outcomes.items():
            if not isinstance(outcome, Open):
                results[lane] = self._metered(results[lane], outcome, cycle)
            elif choices:
                results[lane] = tuple(self._metered(results[lane], choice, cycle) for choice in sorted(outcome.choices, key=str))
            else:
                raise ModelError(
                    f"cycle {cycle}: the meter of lane {lane}'s key may give any of {sorted(outcome.choices, key=str)}"
                )
        return results

    def _metered(self, result, outcome, cycle):
        if outcome == FAIL:
            return Result(
                tag=result.tag,
                err_uncorrectable=1,
                action=self.fail_action(cycle),
                next_hop=self.fail_next_hop(cycle),
            )
        action = result.action
        if outcome == RED and self.meters.profile(action.rate_class, cycle).red_drop:
            action = replace(action, verdict=VERDICT_DROP)
        return result.replace(action=action, metered=1, color=outcome)

    def meter_observe(self, open_lane, result):
        """The block gave ``result`` for a lane whose outcome was open."""
        outcome = FAIL if result.err_uncorrectable else result.color
        self.meters.observe_key(open_lane, outcome)

    def meter_sweep_rewrote(self, rule_id, cycle=None):
        """The sweep was seen to log an uncorrectable bank of a meter (UE_LOG
        with the scrub bit), so it rewrote the row full. Call it once no key
        on the meter is in flight. ``cycle`` is when it was seen."""
        self.meters.sweep_rewrote(rule_id)

    def result(self, key, cycle, lane=0, malformed=False):
        """The result of a beat that carries this one key."""
        lanes = [None] * self.lanes
        lanes[lane] = (key, malformed)
        return self.beat(cycle, lanes)[lane]

    def stage_meter_profile(self, rate_class, profile):
        """Writes of the five staged registers of a meter profile."""
        self.meters.stage(rate_class, profile)

    def meter_apply(self, cycle):
        """A METER_APPLY whose B is first offered in ``cycle``."""
        self.meters.apply(cycle)

    def set_meter_sweep(self, enabled, cycle):
        """A METER_CONTROL write whose B is first offered in ``cycle``."""
        self.meters.set_sweep(enabled, cycle)

    def meter_command(self, b_cycle, op, rule_id, row=None, injection=None):
        """A METER_CMD whose B is first offered in ``b_cycle``; see Meters.command."""
        if not 0 <= rule_id < self.geometry.rules or op not in (0, 1, 2):
            raise ModelError(f"meter command op {op} on rule {rule_id} is refused by the block")
        if op == 1 and not isinstance(row, MeterRow):
            raise ModelError("a meter write command needs the row it writes")
        return self.meters.command(b_cycle, op, rule_id, row, injection)

    def meter_row(self, rule_id):
        """MeterRow of a rule ID after every update given so far."""
        return self.meters.row(rule_id)

    def meter_clock(self, rate_class, cycle):
        """(peak, committed) of a clock read with its address handshake in ``cycle``."""
        return self.meters.clock_read(rate_class, cycle)

    def color_counts(self):
        """Counters 13, 14 and 15: green, yellow and red results so far."""
        green, yellow, red = self.meters.colors
        return {13: green, 14: yellow, 15: red}

    def meter_log(self):
        """UE_LOG words of the uncorrectable meter reports taken so far, oldest first."""
        return [report.word() for report in self.meters.taken("uncorrectable")]

    def meter_corrected(self):
        """Taken corrected meter reports, in order, as CORR_LAST words with the
        repeats that CORR_LAST suppresses left out."""
        words = []
        for report in self.meters.taken("corrected"):
            word = report.word() & ~(1 << 30)
            if not words or words[-1] != word:
                words.append(word)
        return words

    def expected(self, key, accept_cycle):
        """classify() as the 64-bit result word (TDATA)."""
        return self.classify(key, accept_cycle).to_int()

    def expected_tuser(self, key, accept_cycle):
        """classify() as the 64-bit result sideband (TUSER)."""
        return self.classify(key, accept_cycle).tuser()


def linear_winner(rules, key):
    """Winner of a list of Rules or (Rule, Action) pairs by Rule.matches, for cross-checks."""
    best = None
    for item in rules:
        rule = item if isinstance(item, Rule) else item[0]
        if rule.matches(key) and (best is None or rule.rank < best.rank):
            best = rule
    return best
