import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer
from cocotb.utils import get_sim_time

import stats_model as sm

SLOTS = 8
IDLE_SLOT = 7
TILE_ROWS = 128
CLOCK_NS = 10


class StatsBench:
    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED * 7919 + salt)
        self.rules = int(dut.RULES.value)
        self.lanes = int(dut.LANES.value)
        self.packet_bits = int(dut.PACKET_W.value)
        self.byte_bits = int(dut.BYTE_W.value)
        self.model = sm.StatsModel(self.rules, self.packet_bits, self.byte_bits, self.lanes)
        self.cycle = 0
        self.slot = 0
        self.snap_requested = False
        self.snap_first_look = False
        self.snapshots = 0
        self.window_hits = 0
        self.split_snapshots = 0
        self.pulses = 0
        self.hits = 0
        self.touched = set()
        self.lanes_used = set()
        self.new_lane_models()
        for name in ("rst_n", "stats_valid", "stats_rule_id", "stats_length", "snap", "snap_rule"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    def new_lane_models(self):
        """One exact counter model per lane, for the saturation pulses, which each
        lane raises from its own counters."""
        self.lane_models = [
            sm.StatsModel(self.rules, self.packet_bits, self.byte_bits) for _ in range(self.lanes)
        ]
        self.expected_pulses = 0
        self.pulses_exact = True

    # reset and initialization
    async def reset(self, cycles=3, snap_rule=None):
        self.dut.rst_n.value = 0
        self.dut.stats_valid.value = 0
        self.dut.snap.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
        self.model = sm.StatsModel(self.rules, self.packet_bits, self.byte_bits, self.lanes)
        self.snap_requested = False
        self.pulses = 0
        self.touched = set()
        self.lanes_used = set()
        self.new_lane_models()
        self.dut.rst_n.value = 1
        if snap_rule is not None:
            self.dut.snap.value = 1
            self.dut.snap_rule.value = snap_rule
            self.model.open_snapshot(snap_rule)
            self.snap_requested = True
            self.snap_first_look = True

    async def wait_init(self):
        # wait for the edge of init_done rather than look at every cycle of the sweep
        start = self.cycle
        if not int(self.dut.init_done.value):
            began = get_sim_time("ns")
            limit = Timer((self.rules + 5) * CLOCK_NS, "ns")
            await First(RisingEdge(self.dut.init_done), limit)
            assert int(self.dut.init_done.value), "initialization sweep too long"
            await FallingEdge(self.dut.clk)
            self.cycle += round((get_sim_time("ns") - began) / CLOCK_NS)
        assert self.cycle - start <= self.rules + 4, "initialization sweep too long"
        assert self.cycle - start >= self.rules, "initialization ended before every row"

    # one cycle: check what the last edge produced, then drive the next one
    async def step(self, hit=None, snap_rule=None, lanes=None):
        """One cycle. hit is a (rule ID, length) for lane 0, lanes one such hit or
        None for every lane."""
        dut = self.dut
        if lanes is None:
            lanes = [hit] + [None] * (self.lanes - 1)
        assert len(lanes) == self.lanes
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.slot = (self.slot + 1) % SLOTS
        self.pulses += int(dut.saturated.value)

        if self.snap_requested:
            busy = int(dut.snap_busy.value)
            if self.snap_first_look:
                assert busy, f"cycle {self.cycle}: snapshot not busy after the command"
                self.snap_first_look = False
            if busy:
                assert not int(dut.snap_valid.value), "snapshot held while busy"
            else:
                assert int(dut.snap_valid.value), "snapshot done but not held"
                observed = (
                    int(dut.snap_packets.value),
                    int(dut.snap_bytes.value),
                    int(dut.snap_flags.value),
                )
                index, bases, lengths = self.model.window
                taken = self.model.close_snapshot(observed)
                assert taken, (
                    f"cycle {self.cycle}: snapshot of rule {index} read {observed}, "
                    f"counters were {bases} with {len(lengths)} hits {lengths} in the window"
                )
                self.snap_requested = False
                self.snapshots += 1
                self.window_hits += len(lengths)
                self.close_lane_snapshot(index, lengths)
                self.split_snapshots += int(any(0 < count < len(lengths) for count in taken))

        dut.snap.value = 0
        if snap_rule is not None and not self.snap_requested:
            dut.snap.value = 1
            dut.snap_rule.value = snap_rule
            self.model.open_snapshot(snap_rule)
            self.snap_requested = True
            self.snap_first_look = True

        valid = rule_ids = lengths = 0
        newly = False
        for lane, lane_hit in enumerate(lanes):
            if lane_hit is None:
                continue
            rule_id, length = lane_hit
            valid |= 1 << lane
            rule_ids |= rule_id << (sm.RULE_ID_BITS * lane)
            lengths |= length << (sm.LENGTH_BITS * lane)
            self.model.hit(rule_id, length, self.cycle)
            self.touched.add(self.model.index(rule_id))
            self.lanes_used.add(lane)
            self.hits += 1
            lane_model = self.lane_models[lane]
            before = lane_model.saturations
            lane_model.hit(rule_id, length)
            newly |= lane_model.saturations > before
        # lanes that saturate in the same cycle raise one pulse
        self.expected_pulses += int(newly)
        dut.stats_valid.value = valid
        dut.stats_rule_id.value = rule_ids
        dut.stats_length.value = lengths

    def close_lane_snapshot(self, index, lengths):
        """Clear the rule in every lane's model. Hits in the snapshot's window fall on
        either side of it in each lane, so the lane models are no longer exact."""
        if lengths and self.lanes > 1:
            self.pulses_exact = False
        for lane_model in self.lane_models:
            lane_model.counters[index] = [sm.Counter()]

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def settle(self):
        for _ in range(200):
            if not self.snap_requested:
                break
            await self.step()
        assert not self.snap_requested, "snapshot never completed"
        await self.idle(6)

    async def snapshot(self, rule_id):
        await self.settle()
        await self.step(snap_rule=rule_id)
        await self.settle()

    async def drain_all(self):
        """Snapshot every touched rule with no traffic, so the split is exact."""
        for index in sorted(self.touched):
            await self.snapshot(index)
            assert self.model.counter(index).as_tuple() == (0, 0, 0)
        await self.idle(6)
        if len(self.lanes_used) <= 1:
            if self.model.saturations_exact:
                assert self.pulses == self.model.saturations, (
                    f"{self.pulses} saturation pulses, expected {self.model.saturations}"
                )
        elif self.pulses_exact:
            assert self.pulses == self.expected_pulses, (
                f"{self.pulses} saturation pulses from the lanes, expected {self.expected_pulses}"
            )

    # traffic
    def length(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.1:
            return 0
        if choice < 0.2:
            return 0xFFFF
        if choice < 0.6:
            return rng.randrange(64, 1519)
        return rng.randrange(1 << sm.LENGTH_BITS)

    def hot_rules(self, count):
        """Rules on one tile, neighbours across a tile edge and aliases above RULES."""
        rng = self.rng
        base = rng.randrange(self.rules)
        tile = base - base % TILE_ROWS
        rules = {base}
        while len(rules) < count:
            kind = rng.random()
            if kind < 0.4:
                rules.add(tile + rng.randrange(TILE_ROWS) % self.rules)
            elif kind < 0.6:
                rules.add((tile + TILE_ROWS + rng.randrange(-2, 2)) % self.rules)
            elif kind < 0.8 and self.rules < 1 << sm.RULE_ID_BITS:
                alias = base + self.rules * rng.randrange(1, (1 << sm.RULE_ID_BITS) // self.rules)
                rules.add(alias)
            else:
                rules.add(rng.randrange(1 << sm.RULE_ID_BITS))
        return sorted(rules)


async def start(dut, salt):
    bench = StatsBench(dut, salt)
    await bench.reset()
    await bench.wait_init()
    return bench


@cocotb.test()
async def forwarding_distances(dut):
    """Hits on one rule with every gap the pipeline can hide, alone and interleaved."""
    bench = await start(dut, 1)
    rng = bench.rng
    hot = bench.hot_rules(4)
    target = hot[0]
    others = [rule for rule in hot if bench.model.index(rule) != bench.model.index(target)]
    for gap in range(7):
        for _ in range(6):
            await bench.step(hit=(target, bench.length()))
            for _ in range(gap):
                other = rng.choice(others) if others and rng.random() < 0.7 else None
                await bench.step(hit=(other, bench.length()) if other is not None else None)
    # the same rule and its aliases every cycle
    aliases = [rule for rule in hot if bench.model.index(rule) == bench.model.index(target)]
    aliases.append(target)
    for _ in range(40):
        await bench.step(hit=(rng.choice(aliases), bench.length()))
    await bench.idle(4)
    await bench.drain_all()
    assert bench.hits > 100


@cocotb.test()
async def random_traffic(dut):
    """Seven hits in eight cycles and longer bursts, with snapshots in between."""
    bench = await start(dut, 2)
    rng = bench.rng
    hot = bench.hot_rules(10)
    burst = 0
    for _ in range(4000):
        if burst == 0 and rng.random() < 0.02:
            burst = rng.randrange(7, 20)
        if burst:
            burst -= 1
            send = True
        else:
            send = bench.slot != IDLE_SLOT and rng.random() < 0.85
        hit = None
        if send:
            rule = rng.choice(hot) if rng.random() < 0.8 else rng.randrange(1 << sm.RULE_ID_BITS)
            hit = (rule, bench.length())
        snap = None
        if not bench.snap_requested and rng.random() < 0.05:
            snap = rng.choice(hot) if rng.random() < 0.8 else rng.randrange(bench.rules)
        await bench.step(hit=hit, snap_rule=snap)
    await bench.settle()
    await bench.drain_all()
    assert bench.snapshots > 100 and bench.window_hits > 50


@cocotb.test()
async def snapshot_under_load(dut):
    """A snapshot of a rule hit in every free slot splits its hits exactly once."""
    bench = await start(dut, 3)
    rng = bench.rng
    target = bench.hot_rules(1)[0]
    for _ in range(60):
        lead = rng.randrange(12)
        for step in range(lead + 24):
            hit = (target, bench.length()) if bench.slot != IDLE_SLOT else None
            snap = target if step == lead else None
            await bench.step(hit=hit, snap_rule=snap)
        # a later snapshot must hold what the earlier one left behind
        await bench.settle()
    await bench.drain_all()
    assert bench.snapshots >= 60 and bench.window_hits > 100


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with hits and a snapshot in flight, then a snapshot in the first cycle after."""
    bench = await start(dut, 4)
    rng = bench.rng
    hot = bench.hot_rules(4)
    for _ in range(3):
        for step in range(rng.randrange(20, 60)):
            hit = (rng.choice(hot), bench.length()) if bench.slot != IDLE_SLOT else None
            snap = rng.choice(hot) if step == 10 else None
            await bench.step(hit=hit, snap_rule=snap)
        # the snapshot waits for the sweep and reads cleared counters
        await bench.reset(rng.randrange(1, 4), snap_rule=hot[0])
        await bench.step()
        assert not int(dut.init_done.value)
        while bench.snap_requested:
            await bench.step()
            assert bench.cycle < 10 * bench.rules + 100000
        assert int(dut.init_done.value), "snapshot finished before the sweep"
        for rule in hot[1:]:
            await bench.snapshot(rule)
    for _ in range(200):
        await bench.step(hit=(rng.choice(hot), bench.length()) if bench.slot != IDLE_SLOT else None)
    await bench.settle()
    await bench.drain_all()


@cocotb.test()
async def init_clears_every_row(dut):
    """Counters written before a reset read zero after it, across the whole rule space."""
    bench = await start(dut, 5)
    rng = bench.rng
    rules = [rng.randrange(bench.rules) for _ in range(24)] + [0, bench.rules - 1]
    for rule in rules:
        await bench.step(hit=(rule, bench.length()))
    await bench.idle(8)
    await bench.reset()
    await RisingEdge(dut.init_done)
    await bench.idle(1)
    for rule in rules:
        bench.touched.add(rule)
    await bench.drain_all()
