import random
from dataclasses import dataclass, replace

import cocotb
from cocotb.triggers import RisingEdge
from pyuvm import uvm_sequence
from skmodel import regs, rulegen
from skmodel.builder import build_tree, linear_search
from skmodel.fields import VERDICT_PERMIT, Action, Rule, ipv4_prefix
from update_helpers import write_rows

from env import coverage
from env.axi_agents import OKAY
from env.base_test import SkBaseTest, pack_beat
from env.clocking import cycle_now, wait_cycles
from env.control import Control
from env.key_agent import KeyItem

COLORS = ("green", "yellow", "red")
GREEN, YELLOW, RED = range(3)
FRACTION_BITS = 24
METER_MODULUS = 1 << 32
HALF_MODULUS = 1 << 31
REBASE_LAG = 1 << 30
# the largest lag that a live row reaches before the sweep rewrites it
LARGEST_LAG = (1 << 30) + (1 << 26) + (1 << 25)
# a command whose B is first offered in cycle b stands where a key accepted in b - 40 would
COMMAND_HOLE = 40
OP_NAMES = ("read", "write", "reset")
OP_READ, OP_WRITE, OP_RESET = range(3)
MEMORY_ID_METER = 0x48
# the tag is data bit 68 of a bank row, after the class and the two finish values
TAG_BIT = 68
SLOTS = 8
STOP = object()


def rate(bytes_per_cycle):
    """Rate register value of a rate in bytes per cycle."""
    return round(bytes_per_cycle * (1 << FRACTION_BITS))


@dataclass(frozen=True)
class Profile:
    """Settings of one meter profile, rates as register values."""

    peak_rate: int
    commit_rate: int
    peak_burst: int
    commit_burst: int
    red_drop: bool = False


async def set_profile(control, number, profile):
    await control.meter_profile(
        number,
        profile.peak_rate,
        profile.commit_rate,
        profile.peak_burst,
        profile.commit_burst,
        red_drop=profile.red_drop,
    )


async def apply_profiles(control, profiles):
    """Stages {number: Profile} and makes them current; returns the apply's B cycle."""
    for number, profile in sorted(profiles.items()):
        await set_profile(control, number, profile)
    return await control.meter_apply()


async def meter_command(control, op, rule_id, row=None, expect=OKAY):
    """A meter command, as (B cycle, row read or None)."""
    return tuple(await control.meter_command(op, rule_id, row, expect=expect))


# rules that each match one host pair


def host_rules(count, id_space, seed, classes, ipv6_share=0.4, first_priority=1, fixed=()):
    """``count`` rules that each match one destination host and nothing else, so a
    key made for one is won by it. The first rules take the IDs of ``fixed``, the
    rest are drawn from ``id_space``, and rate classes come from ``classes`` in
    turn. Every action permits, so red drop shows."""
    rng = random.Random(seed)
    free = [rule_id for rule_id in range(id_space) if rule_id not in fixed]
    ids = list(fixed) + rng.sample(free, count - len(fixed))
    pairs = []
    for index, rule_id in enumerate(ids):
        if rng.random() < ipv6_share:
            dst = (0x20010DB8 << 96 | 0xACE << 64 | index + 1, 128)
        else:
            dst = ipv4_prefix(0x0A000000 | (index + 1) << 8 | 7, 32)
        rule = Rule(dst_value=dst[0], dst_len=dst[1], priority=first_priority + index, rule_id=rule_id)
        action = Action(
            verdict=VERDICT_PERMIT,
            queue=index % 64,
            mirror=int(index % 7 == 0),
            rate_class=classes[index % len(classes)],
            flow_mark=rng.getrandbits(16),
        )
        pairs.append((rule, action))
    return pairs


class KeyMaker:
    """Keys that win a chosen rule, with a chosen frame length."""

    def __init__(self, pairs, seed, profile=0):
        self.rules = {rule.rule_id: rule for rule, _ in pairs}
        self.pairs = pairs
        self.rng = random.Random(seed)
        self.profile = profile

    def key(self, rule_id, frame_length, profile=None):
        rule = self.rules[rule_id]
        key = rulegen.key_for_rule(rule, self.rng, self.profile if profile is None else profile)
        key = key.replace(frame_length=frame_length)
        winner = linear_search(self.pairs, key)
        assert winner is not None and winner[0].rule_id == rule_id, (
            f"a key made for rule {rule_id} is won by {winner[0].rule_id if winner else None}"
        )
        return key

    def miss(self, frame_length=64):
        """A key that no rule matches (its destination is outside every host)."""
        while True:
            key = rulegen.random_keys(1, self.rng.getrandbits(32), self.profile)[0]
            key = key.replace(frame_length=frame_length)
            if linear_search(self.pairs, key) is None:
                return key


# results with their meter fields


def meter_fields(values):
    """(metered, color) of a result's fields."""
    return values["metered"], values["color"]


@dataclass
class MeterEntry:
    cycle: int
    lane: int
    key: object
    expected: dict
    actual: dict

    @property
    def metered(self):
        return bool(self.expected["metered"])

    @property
    def color(self):
        return self.expected["color"]

    @property
    def rule_id(self):
        return self.expected["rule_id"]


class MeterLog:
    """Every checked result in key order, with the model's meter fields."""

    def __init__(self, scoreboard, rules):
        self.rules = rules
        self.entries = []
        scoreboard.listeners.append(self.add)

    def add(self, item, view, expected, actual):
        self.entries.append(MeterEntry(item.cycle, getattr(item, "lane", 0), item.key, expected, actual))

    def since(self, first=0, last=None):
        return [
            entry for entry in self.entries
            if entry.cycle >= first and (last is None or entry.cycle < last)
        ]

    def metered(self, first=0, last=None, rule_id=None):
        return [
            entry for entry in self.since(first, last)
            if entry.metered and (rule_id is None or entry.rule_id % self.rules == rule_id % self.rules)
        ]

    def colors(self, first=0, last=None):
        counts = [0, 0, 0]
        for entry in self.metered(first, last):
            counts[entry.color] += 1
        return counts


def forwarding_bins(entries, lanes, rules):
    """Bins of sk.meter.forwarding and sk.meter.lane_pair that the metered entries
    (in key order) reach: ("forwarding", pattern, distance, color) for each key
    with an earlier metered key on its meter at most 8 cycles before, and
    ("pair", color, color) for both lanes of a beat on one meter."""
    last = {}
    seen = set()
    beats = {}
    for entry in entries:
        if not entry.metered:
            continue
        row = entry.rule_id % rules
        previous = last.get(row)
        last[row] = entry
        if previous is not None:
            distance = entry.cycle - previous.cycle
            if lanes == 1:
                pattern = "one_lane"
            elif distance == 0:
                pattern = "same_beat"
            else:
                pattern = f"lane{previous.lane}_lane{entry.lane}"
            if distance <= 8:
                seen.add(("forwarding", pattern, distance, COLORS[entry.color]))
        beats.setdefault((entry.cycle, row), []).append(entry)
    for beat in beats.values():
        if len(beat) == 2:
            first, second = sorted(beat, key=lambda entry: entry.lane)
            seen.add(("pair", COLORS[first.color], COLORS[second.color]))
    return seen


def sample_bins(bins):
    for item in bins:
        if item[0] == "forwarding":
            coverage.sample_meter_forwarding(*item[1:])
        else:
            coverage.sample_meter_lane_pair(*item[1:])


def with_classes(pairs, classes):
    """The pairs with the rate classes of {rule ID: class} changed."""
    return [
        (rule, replace(action, rate_class=classes[rule.rule_id]) if rule.rule_id in classes else action)
        for rule, action in pairs
    ]


def check_tuser_zero_unmetered(log):
    """Every unmetered result has TUSER bits 34:32 zero, as the block sent them."""
    for entry in log.entries:
        if entry.metered:
            continue
        metered, color = meter_fields(entry.actual)
        assert (metered, color) == (0, 0), (
            f"key accepted in cycle {entry.cycle}: unmetered result with metered {metered} color {color}"
        )


async def check_color_counters(test, control):
    """Counters 13 to 15 against the model's colors."""
    wanted = test.reference.model.color_counts()
    for index in (13, 14, 15):
        actual = await control.counter(index)
        assert actual == wanted[index] & 0xFFFFFFFF, (
            f"COUNTER[{index}] is {actual}, the model counts {wanted[index]}"
        )


# beats planned by the cycle they are accepted in


async def slot_phase(test):
    """The residue modulo 8 of the cycles in which no beat is admitted (slot 7),
    found from a run of empty beats."""
    monitor = test.env.keys.monitor
    start = len(monitor.cycles)
    empty = [None] * test.lanes
    await test.send_beats([empty] * 24)
    cycles = monitor.cycles[start:]
    gaps = {cycle + 1 for first, cycle in zip(cycles[1:], cycles) if first != cycle + 1}
    residues = {cycle % SLOTS for cycle in gaps}
    assert len(residues) == 1, f"beats were refused in cycles {sorted(gaps)}, not once in eight"
    return residues.pop()


def next_admitting(cycle, phase):
    return cycle + 1 if cycle % SLOTS == phase else cycle


class PlannedSequence(uvm_sequence):
    """Beats chosen by ``plan(cycle)`` for the cycle in which each is expected to be
    accepted, given the slot-7 phase. A plan returns a list of LANES lanes (as
    ``pack_beat`` takes them), None for a beat with no key, or STOP."""

    def __init__(self, name, plan, phase, lanes):
        super().__init__(name)
        self.plan = plan
        self.phase = phase
        self.lanes = lanes
        self.predicted = []

    async def body(self):
        while True:
            cycle = next_admitting(cycle_now() + 1, self.phase)
            lanes = self.plan(cycle)
            if lanes is STOP:
                return
            if lanes is None:
                lanes = [None] * self.lanes
            key, tdata, tkeep = pack_beat(lanes)
            self.predicted.append(cycle)
            item = KeyItem("planned", key, tdata, tkeep)
            await self.start_item(item)
            await self.finish_item(item)


async def run_plan(test, plan, phase):
    """Sends the beats of ``plan`` and returns the cycles it expected them in."""
    sequence = PlannedSequence("planned", plan, phase, test.lanes)
    await sequence.start(test.env.keys.sequencer)
    return sequence.predicted


async def settle(test, cycles=64):
    await test.drain()
    await wait_cycles(test.dut, cycles)


class MeterTest(SkBaseTest):
    """A tree of host rules committed for profile 0 and meter profiles applied."""

    RULE_COUNT = 300
    PROFILE = 0

    async def start_meters(self, pairs, profiles, sweep=True, injections=None):
        self.control = Control(self.env)
        await self.wait_init()
        self.rules = self.parameters["RULES"]
        self.pairs = pairs
        self.log = MeterLog(self.env.scoreboard, self.rules)
        self.image = await self.reinstall(pairs, injections)
        if not sweep:
            await self.control.meter_sweep(False)
        self.apply_cycle = await apply_profiles(self.control, profiles)
        self.phase = await slot_phase(self)
        self.maker = KeyMaker(pairs, f"{self.seed}/keys", self.PROFILE)

    async def reinstall(self, pairs, injections=None):
        """Sets the bounds of regions 0 and 1, which a reset clears, and installs
        the pairs in region 0."""
        self.bounds = [self.control.region_bounds(0, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await self.control.set_bounds(0, region, self.bounds[region])
        self.region = 0
        return await self.install(pairs, injections)

    async def install(self, pairs, injections=None):
        """Writes the pairs as a tree into the free region and commits it; returns
        the image."""
        image = await self.write_tree(pairs, self.region, injections)
        await self.switch(image)
        return image

    async def write_tree(self, pairs, region, injections=None):
        """Writes the pairs as a tree into ``region`` without a commit.
        ``injections(image)`` maps an image (target, row) to the INJECT word and
        positions that its write takes."""
        geometry = self.reference.geometry
        image = build_tree(pairs, geometry.leaf_size, geometry, self.bounds[region], region=region)
        assert not image.unplaced, f"{len(image.unplaced)} rules did not fit the tree"
        injections = injections(image) if injections else {}
        others = [place for place in image.memory if place not in injections]
        await write_rows(self.env, image, others)
        for place, (word, positions) in injections.items():
            await self.control.write(regs.INJECT_POS, positions[0] | positions[-1] << 16)
            await self.control.write(regs.INJECT, word)
            await write_rows(self.env, image, [place])
            armed = await self.control.read(regs.INJECT)
            assert not armed >> 31, f"injection {word:#x} still armed after its row"
        self.reference.image_written(image)
        image.pairs = pairs
        return image

    async def switch(self, image):
        """Commits an image written before; returns the commit point."""
        await self.control.arm(self.PROFILE, 0, image.descriptor)
        record = await self.control.commit_ok(self.PROFILE, 0b1)
        self.region = 1 - image.region
        self.pairs = image.pairs
        return record.b_cycle

    async def finish_meters(self):
        await settle(self)
        check_tuser_zero_unmetered(self.log)
        await check_color_counters(self, self.control)


async def until_cycle(dut, cycle):
    """Returns right after the edge of ``cycle``, or at once if it has passed."""
    while cycle_now() < cycle:
        await RisingEdge(dut.clk)


class SweepWatch:
    """Polls METER_SWEEP with two reads open at a time and keeps each sample as
    (first cycle, last cycle, value): the cycles in which the read was issued and
    answered, between which the register was sampled."""

    def __init__(self, test, readers=2):
        self.test = test
        self.samples = []
        self.running = True
        self.tasks = [cocotb.start_soon(self.poll()) for _ in range(readers)]

    async def poll(self):
        control = self.test.control
        while self.running:
            first = cycle_now()
            value = await control.read(regs.METER_SWEEP)
            self.samples.append((first, cycle_now(), value))

    async def stop(self):
        self.running = False
        for task in self.tasks:
            await task

    def boundaries(self, since=0):
        """(earliest, latest) cycle of each increment of the pass count seen after
        ``since``: it happened after the last sample of the old value was issued
        and before the first sample of the new value was answered."""
        ordered = sorted(sample for sample in self.samples if sample[0] >= since)
        found = []
        for before, after in zip(ordered, ordered[1:]):
            if after[2] != before[2]:
                found.append((before[0], after[1]))
        return found

    async def next_boundary(self, since, limit):
        start = cycle_now()
        while True:
            found = self.boundaries(since)
            if found:
                return found[0]
            assert cycle_now() - start < limit, f"no sweep pass ended within {limit} cycles"
            await wait_cycles(self.test.dut, 8)


class CommandAim:
    """Learns where a meter command lands among the cycles without a key, so a
    later one can be started to take a chosen one.

    A command whose METER_CMD handshake is in cycle h takes the first keyless
    acceptance cycle at or after h + k, for a delay k that is learned within
    bounds from earlier commands (with the sweep off, nothing else competes for
    those cycles). ``lead`` is the time from starting the command to its
    handshake."""

    def __init__(self):
        self.low = None
        self.high = None
        self.lead = 0

    def learn(self, start, handshake, hole, previous_hole):
        self.lead = max(self.lead, handshake - start)
        low = previous_hole - handshake + 1
        high = hole - handshake
        self.low = low if self.low is None else max(self.low, low)
        self.high = high if self.high is None else min(self.high, high)

    @property
    def ready(self):
        return self.high is not None and self.low <= self.high

    def start_for(self, hole):
        return hole - self.high - self.lead


def holes_between(test, first, last):
    """Cycles in [first, last] in which no beat with a key was accepted."""
    taken = {accept.cycle for accept in test.env.scoreboard.accepted}
    return [cycle for cycle in range(first, last + 1) if cycle not in taken]


def command_record(test, b_cycle):
    """The control write of METER_CMD answered in ``b_cycle``."""
    for record in reversed(test.env.csr.writes):
        if record.address == regs.METER_CMD and record.b_cycle == b_cycle:
            return record
    raise AssertionError(f"no METER_CMD write answered in cycle {b_cycle}")


class Plan:
    """Beats placed at chosen cycles, and in every other cycle the beat that
    ``filler(cycle)`` gives (None for a beat with no key), for PlannedSequence."""

    def __init__(self, filler):
        self.placed = {}
        self.filler = filler
        self.running = True

    def place(self, cycle, lanes):
        assert cycle > cycle_now() + 1, f"beat placed in cycle {cycle}, which is already due"
        self.placed[cycle] = lanes

    def __call__(self, cycle):
        if not self.running:
            return STOP
        if cycle in self.placed:
            return self.placed.pop(cycle)
        return self.filler(cycle)


def start_plan(test, plan):
    return cocotb.start_soon(run_plan(test, plan, test.phase))


def next_slot_seven(cycle, phase):
    """The first cycle at or after ``cycle`` in which no beat is admitted."""
    return cycle + (phase - cycle) % SLOTS


async def place_keys(test, placements, lead=12):
    """Sends beats at chosen offsets from a start ``lead`` cycles ahead, with beats
    without a key in between. ``placements`` maps an offset to a beat's lanes.
    Offsets that fall on slot 7 move on by one. Returns the start cycle."""
    start = next_admitting(cycle_now() + lead, test.phase)
    plan = Plan(lambda cycle: None)
    last = start
    for offset, lanes in sorted(placements.items()):
        cycle = next_admitting(start + offset, test.phase)
        while cycle in plan.placed:
            cycle = next_admitting(cycle + 1, test.phase)
        plan.place(cycle, lanes)
        last = max(last, cycle)
    task = start_plan(test, plan)
    await until_cycle(test.dut, last + 1)
    plan.running = False
    await task
    return start


async def read_log(control):
    """Empties UE_LOG; returns its entries as (valid, scrub, lane, memory ID, row)."""
    entries = []
    while True:
        value = await control.read(regs.UE_LOG)
        if not value >> 31:
            return entries
        entries.append((value >> 31 & 1, value >> 30 & 1, regs.ERR_LANE(value), value >> 16 & 0x7F, value & 0xFFFF))
