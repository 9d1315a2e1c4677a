import random
from collections import deque

from skmodel import regs, rulegen
from skmodel.builder import partition
from skmodel.fields import Action
from skmodel.refmodel import LATENCY

import cocotb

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
