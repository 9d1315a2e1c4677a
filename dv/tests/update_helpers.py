import random
from collections import deque

from skmodel import regs, rulegen
from skmodel.builder import BURST_BYTES, IMAGE_TARGET_SHIFT, image_address, partition
from skmodel.fields import (
    TARGET_ACTION,
    TARGET_BEATS,
    TARGET_CUT1,
    TARGET_LEAF,
    TARGET_SPLIT0,
    Action,
    row_bytes,
)
from skmodel.refmodel import LATENCY

import cocotb

from env import coverage
from env.axi_agents import OKAY
from env.clocking import cycle_now, wait_cycles

# B of a commit after its write handshake
COMMIT_ACK_LIMIT = 8
# the control port executes nothing after a commit until this many cycles after its B
COMMIT_GAP = 2
# a retired region or spill entry is FREE within this window after the commit point
DRAIN_FIRST = 3
DRAIN_LAST = LATENCY
# a held write is checked again in the cycle after its region turns FREE
RELEASE_SLACK = 2
# a key accepted just before a commit point still reads the retired region this long after it
HELD_WINDOW = 8
# sets that supply large trees, taken for their rules small in both addresses
BIG_SETS = tuple(f"mix-2000-{322 + index}" for index in range(40))


class ResultLog:
    """Keeps every checked result with its key, as the scoreboard saw it."""

    def __init__(self, scoreboard):
        self.entries = []
        scoreboard.listeners.append(self.add)

    def add(self, accept, beat, expected, actual):
        self.entries.append((accept.cycle, accept.key, expected, actual))

    def between(self, first=0, last=None, profile=None):
        """Entries whose key was accepted in [first, last)."""
        return [
            entry
            for entry in self.entries
            if first <= entry[0]
            and (last is None or entry[0] < last)
            and (profile is None or entry[1].profile == profile)
        ]


def check_every_latency(scoreboard):
    """Every result was taken exactly L cycles after its key."""
    assert scoreboard.checked, "no result was checked"
    assert scoreboard.exact_latency == scoreboard.checked, (
        f"{scoreboard.checked - scoreboard.exact_latency} of {scoreboard.checked} results "
        f"met a stalled result port"
    )
    assert set(scoreboard.latencies) == {
        LATENCY
    }, f"latencies {dict(scoreboard.latencies)}, expected only {LATENCY}"


def check_commit_ack(record):
    handshake = max(record.aw_cycle, record.w_cycle)
    print(f"commit_ack_cycles={record.b_cycle - handshake}", flush=True)
    assert (
        record.b_cycle - handshake <= COMMIT_ACK_LIMIT
    ), f"commit acknowledged {record.b_cycle - handshake} cycles after its handshake"


def check_after_commit(commit, records):
    """Writes issued behind a commit execute no earlier than its B plus the gap."""
    for record in records:
        assert record.b_cycle >= commit.b_cycle + COMMIT_GAP, (
            f"write to {record.address:#06x} answered {record.b_cycle - commit.b_cycle} "
            f"cycles after the commit point"
        )


def keys_in_flight(scoreboard, point):
    """Keys accepted in the last HELD_WINDOW cycles before a commit point."""
    return [accept for accept in scoreboard.accepted if point - HELD_WINDOW <= accept.cycle < point]


def first_offer(burst):
    return burst.aw_cycle - burst.aw_wait


def check_retired_write(test, burst, point, index):
    """Checks the first burst to a region retired at commit point ``point``: taken
    within the drain window, and held when keys that read the region were in flight.
    Returns its offer and handshake cycles relative to the point."""
    offered = first_offer(burst) - point
    taken = burst.aw_cycle - point
    test.logger.info(f"update {index}: first burst offered at T{offered:+d}, taken at T{taken:+d}")
    assert taken >= DRAIN_FIRST, f"update {index}: write to the region retired at T taken at T{taken:+d}"
    if offered < HELD_WINDOW and keys_in_flight(test.env.scoreboard, point):
        assert burst.aw_wait > 0, f"update {index}: write offered at T{offered:+d} taken at once"
        coverage.sample_image_held("held")
    assert (
        taken <= DRAIN_LAST + RELEASE_SLACK
    ), f"update {index}: held write taken at T{taken:+d}, after the drain window"
    return offered, taken


async def write_bursts(env, writes, outstanding=1):
    """Issues image bursts with up to ``outstanding`` open; returns their responses in order."""
    open_writes = deque()
    responses = []
    for address, data in writes:
        if len(open_writes) >= outstanding:
            responses.append(await open_writes.popleft())
        open_writes.append(cocotb.start_soon(env.image.write(address, data)))
    while open_writes:
        responses.append(await open_writes.popleft())
    return responses


async def write_image(env, image, outstanding=1):
    """Writes a tree image and registers it with the reference once every burst is OKAY."""
    responses = await write_bursts(env, image.writes(), outstanding)
    bad = [(index, resp) for index, resp in enumerate(responses) if resp != OKAY]
    assert not bad, f"image bursts refused (index, response): {bad[:4]}"
    env.scoreboard.reference.image_written(image)
    return responses


async def spill_state(control, entry):
    """(shadow, active, draining, owner) of one spill entry."""
    await control.write(regs.SPILL_SELECT, entry)
    value = await control.read(regs.SPILL_STATE)
    return value & 1, value >> 1 & 1, value >> 2 & 1, value >> 8 & 0x3F


async def region_state(control, pipeline, region, memory=0):
    """(state, rows pending) of one region."""
    await control.write(regs.REGION_SELECT, regs.REGION_SELECT_WORD(region, pipeline, memory))
    value = await control.read(regs.REGION_STATE)
    return value & 0x3, value >> 16


def spare_ids(pairs, id_space, count, seed):
    """Rule IDs that none of ``pairs`` uses."""
    used = {rule.rule_id for rule, _ in pairs}
    free = [rule_id for rule_id in range(id_space) if rule_id not in used]
    return random.Random(seed).sample(free, count)


def renumber(pairs, ids):
    return [(rule.replace(rule_id=rule_id), action) for (rule, action), rule_id in zip(pairs, ids)]


def small_rules(count, id_space, ids, offset=0):
    """``count`` rules whose source and destination prefixes are both small, renumbered."""
    pairs = []
    priority = 0
    for name in BIG_SETS[offset:]:
        generated = rulegen.generate(
            name, id_space=id_space, first_priority=priority, catch_all=False
        )
        pairs += partition(generated, 4, balance=False)[0]
        priority = generated[-1][0].priority + 1
        if len(pairs) >= count:
            return renumber(pairs[:count], ids)
    raise ValueError(f"the sets hold fewer than {count} rules small in both addresses")


def marked_action(verdict, mark, queue=0):
    return Action(verdict=verdict, queue=queue, flow_mark=mark & 0xFFFF)


class Pool:
    """A key pool that a test can swap while traffic runs."""

    def __init__(self, rng, keys):
        self.rng = rng
        self.keys = list(keys)

    def draw(self, count):
        return self.rng.choices(self.keys, k=count)


async def wait_until(dut, condition, limit, text):
    start = cycle_now()
    while not condition():
        assert cycle_now() - start < limit, text
        await wait_cycles(dut, 1)


async def write_rows(env, image, rows):
    """Writes (target, row) rows of an image in bursts of consecutive rows."""
    run = []
    for target, row in sorted(rows):
        address = image_address(target, image.pipeline, image.region, row)
        if run and (target != run[-1][0] or row != run[-1][1] + 1 or address % BURST_BYTES == 0):
            await write_run(env, image, run)
            run = []
        run.append((target, row))
    if run:
        await write_run(env, image, run)


async def write_run(env, image, run):
    target, first = run[0]
    data = b"".join(row_bytes(image.memory[item], TARGET_BEATS[target]) for item in run)
    address = image_address(target, image.pipeline, image.region, first)
    resp = await env.image.write(address, data)
    assert resp == OKAY, f"image burst at {address:#012x} answered {resp}"


# maintenance network nets of the top

from dataclasses import dataclass, field  # noqa: E402

from cocotb.triggers import RisingEdge  # noqa: E402
from skmodel.geometry import MEMORY_ID_ACTION  # noqa: E402
from skmodel.walker import walk  # noqa: E402

from env.sampling import is_high, read_bits  # noqa: E402

MEM_ID_BITS = 7
MNT_ROW_BITS = 16
INJ_POS_BITS = 10
# a slot event in cycle e shows on the status nets in cycle e + 2
STATUS_DELAY = 2
# one free cycle in every eight at full admitted load
FREE_PERIOD = 8
SCRUB_TURN = 15


@dataclass
class MntCommand:
    cycle: int
    scrub: bool
    memory: int
    row: int
    inj: bool = False
    two: bool = False
    pos1: int = 0
    pos0: int = 0


@dataclass
class MntStatus:
    cycle: int
    memory: int
    landed: bool
    corrected: bool
    uncorrectable: bool
    freed: bool


def bits(text, start, width):
    return int(text[start : start + width].replace("X", "0").replace("Z", "0"), 2)


def decode_command(cycle, text):
    """The header of a mnt_cmd value, MSB first: valid, scrub, memory, row, marks."""
    if text[0] != "1":
        return None
    position = 2
    memory = bits(text, position, MEM_ID_BITS)
    position += MEM_ID_BITS
    row = bits(text, position, MNT_ROW_BITS)
    position += MNT_ROW_BITS
    inj = text[position] == "1"
    two = text[position + 1] == "1"
    pos1 = bits(text, position + 2, INJ_POS_BITS)
    pos0 = bits(text, position + 2 + INJ_POS_BITS, INJ_POS_BITS)
    return MntCommand(cycle, text[1] == "1", memory, row, inj, two, pos1, pos0)


@dataclass
class NetworkMonitor:
    """Records the head's bus, the status returns of some memories in lane 0,
    the scrub handshakes and the injection handshake of the top, as sampled at
    each edge."""

    dut: object
    memories: list
    commands: list = field(default_factory=list)
    status: list = field(default_factory=list)
    scrub_handshakes: list = field(default_factory=list)
    inj_taken: list = field(default_factory=list)
    running: bool = True
    task: object = None

    def start(self):
        status = self.dut.u_dut.g_lane[0].u_lane.o_mnt_status
        self.handles = {memory: status[memory] for memory in self.memories}
        self.task = cocotb.start_soon(self.run())
        return self

    async def stop(self):
        self.running = False
        await self.task

    async def run(self):
        dut = self.dut
        top = dut.u_dut
        rst_n = dut.rst_n
        mnt_cmd = top.mnt_cmd
        scrub_cmd = top.scrub_cmd
        scrub_ready = top.scrub_ready
        inj_taken = top.inj_taken
        edge = RisingEdge(dut.clk)
        while self.running:
            await edge
            if not is_high(rst_n):
                continue
            cycle = cycle_now()
            command = decode_command(cycle, read_bits(mnt_cmd))
            if command is not None:
                self.commands.append(command)
            for memory, handle in self.handles.items():
                text = read_bits(handle)
                if "1" in text:
                    self.status.append(
                        MntStatus(
                            cycle, memory, text[0] == "1", text[1] == "1", text[2] == "1",
                            text[3] == "1",
                        )
                    )
            scrub = read_bits(scrub_cmd)
            if scrub[0] == "1" and is_high(scrub_ready):
                self.scrub_handshakes.append(
                    (cycle, bits(scrub, 1, MEM_ID_BITS), bits(scrub, 1 + MEM_ID_BITS, MNT_ROW_BITS))
                )
            if is_high(inj_taken):
                self.inj_taken.append(cycle)

    def images(self, memory, first=0, last=None):
        return [
            command
            for command in self.commands
            if not command.scrub and command.memory == memory and first <= command.cycle
            and (last is None or command.cycle <= last)
        ]

    def scrubs(self, memory, first=0, last=None):
        return [
            command
            for command in self.commands
            if command.scrub and command.memory == memory and first <= command.cycle
            and (last is None or command.cycle <= last)
        ]

    def reports(self, memory, kind, first=0, last=None):
        """Cycles of one kind of status report of a memory."""
        return [
            report.cycle
            for report in self.status
            if report.memory == memory and getattr(report, kind) and first <= report.cycle
            and (last is None or report.cycle <= last)
        ]


def memory_readers(image, keys, geometry):
    """Memory IDs that every key's walk of the image reads, the action memory when
    every key wins a tree rule."""
    common = None
    for key in keys:
        walked = walk(image, key, strict=False)
        read = {memory for memory, _ in walked.reads}
        if walked.hit:
            read.add(MEMORY_ID_ACTION)
        common = read if common is None else common & read
    return common or set()


def tree_hit_keys(reference, keys, cycle):
    """Keys whose winner under the version current at ``cycle`` is a tree rule."""
    chosen = []
    for key in keys:
        best = reference.model.search(key, cycle)
        if best is not None and not best[2]:
            chosen.append(key)
    return chosen


class StrobeFault:
    """Clears strobe byte 0 of chosen W beats of the next image bursts; beats are
    counted from the moment the fault is placed."""

    def __init__(self, master, beats):
        self.channel = master.write_if.w_channel
        self.beats = set(beats)
        self.count = 0
        self.send = self.channel.send
        self.channel.send = self.faulty_send

    async def faulty_send(self, beat):
        if self.count in self.beats:
            beat.wstrb = int(beat.wstrb) & ~1
        self.count += 1
        await self.send(beat)

    def remove(self):
        self.channel.send = self.send


class StreamWriter:
    """Keeps image bursts going from a queue that the test can refill or jump."""

    def __init__(self, env, outstanding=2):
        self.env = env
        self.outstanding = outstanding
        self.queue = deque()
        self.urgent = deque()
        self.responses = []
        self.running = True
        self.task = None
        self.refill = None

    def start(self):
        self.task = cocotb.start_soon(self.run())
        return self

    async def run(self):
        open_writes = deque()
        while self.running or self.urgent:
            if not self.queue and not self.urgent and self.refill is not None:
                self.queue.extend(self.refill())
            source = self.urgent if self.urgent else self.queue
            if not source:
                await wait_cycles(self.env.image.dut, 1)
                continue
            address, data = source.popleft()
            if len(open_writes) >= self.outstanding:
                await self.retire(open_writes)
            open_writes.append(
                (address, cocotb.start_soon(self.env.image.write(address, data)))
            )
            while open_writes and open_writes[0][1].done():
                await self.retire(open_writes)
        while open_writes:
            await self.retire(open_writes)

    async def retire(self, open_writes):
        address, task = open_writes.popleft()
        self.responses.append((address, await task))

    async def stop(self):
        self.running = False
        await self.task
        return self.responses


def row_writes(image, target, rows, data=None):
    """Single-row image writes of ``rows`` of one target, from the image or ``data``."""
    beats = TARGET_BEATS[target]
    writes = []
    for row in rows:
        value = image.memory.get((target, row), 0) if data is None else data
        writes.append((image_address(target, image.pipeline, image.region, row), row_bytes(value, beats)))
    return writes


def interleaved_rows(image, repeat=1):
    """(target, row) items of an image taken round-robin over its targets, ``repeat``
    rows of one target at a time."""
    by_target = {}
    for target, row in sorted(image.memory):
        by_target.setdefault(target, []).append((target, row))
    order = []
    while any(by_target.values()):
        for target in sorted(by_target):
            items = by_target[target]
            order.extend(items[:repeat])
            del items[:repeat]
    return order


def single_row_writes(image, items):
    return [
        (
            image_address(target, image.pipeline, image.region, row),
            row_bytes(image.memory[(target, row)], TARGET_BEATS[target]),
        )
        for target, row in items
    ]


def most_at_once(starts, ends):
    """Largest number of open intervals given their start and end cycles."""
    events = sorted([(cycle, 1) for cycle in starts] + [(cycle, -1) for cycle in ends])
    level = peak = 0
    for _, step in events:
        level += step
        peak = max(peak, level)
    return peak


def open_counts(starts, ends, first, last):
    """Number of intervals [start, end) open in each cycle from ``first`` to ``last``."""
    steps = [0] * (last - first + 2)
    for cycle in starts:
        if cycle <= last:
            steps[max(cycle, first) - first] += 1
    for cycle in ends:
        if cycle <= last:
            steps[max(cycle, first) - first] -= 1
    levels = []
    level = 0
    for step in steps[:-1]:
        level += step
        levels.append(level)
    return levels


def longest_burst(writes, kind):
    """Index of the longest burst of an image to the action, leaf, cut-1 or a split memory."""
    def matches(address):
        target = address >> IMAGE_TARGET_SHIFT & 0xF
        if kind == "action":
            return target == TARGET_ACTION
        if kind == "leaf":
            return target == TARGET_LEAF
        if kind == "cut1":
            return target == TARGET_CUT1
        return TARGET_SPLIT0 <= target < TARGET_LEAF

    chosen = [(len(data), index) for index, (address, data) in enumerate(writes) if matches(address)]
    assert chosen, f"the image has no {kind} burst"
    return max(chosen)[1]
