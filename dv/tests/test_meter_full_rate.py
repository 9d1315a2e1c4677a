import random

import pyuvm
from meter_helpers import MeterTest, Profile, host_rules, rate, settle, with_classes
from skmodel import regs
from update_helpers import check_every_latency

from env import coverage
from env.base_test import full_rate_faults
from env.clocking import cycle_now, wait_cycles

CLASSES = tuple(range(1, 16))
LATENCY = 40
AFTER_COMMIT = 400
HOT_RULES = 30
HOT_SHARE = 0.7
SWEEP_LIMIT = 40_000
FRAMES = (64, 1518)


def profiles(seed):
    """Fifteen profiles, a few with red drop, slow enough that the hot rules
    see every color."""
    rng = random.Random(seed)
    sets = {}
    for number in CLASSES:
        commit = rng.uniform(0.5, 8)
        peak = commit * rng.uniform(1.5, 3)
        sets[number] = Profile(
            rate(peak), rate(commit), rng.randint(3000, 12_000), rng.randint(1600, 6000), number % 4 == 0
        )
    return sets


@pyuvm.test()
class MeterFullRate(MeterTest):
    """Every key metered at the full admission rate: mixed IPv4 and IPv6 keys on
    rules of all fifteen classes, in every lane of seven beats in every eight
    cycles, while a tree image with other classes for the same rules is written
    through the image port and committed, and the meter sweep runs in the cycles
    that keys leave free until one of its passes ends. No beat is
    refused a slot, every key gets its result exactly L = 40 cycles after it was
    accepted, and every result is metered and checked against the model. The
    test prints the beats, keys and results of the measured span."""

    async def body(self):
        rules = self.parameters["RULES"]
        pairs = host_rules(self.RULE_COUNT, rules, f"{self.seed}/rules", CLASSES)
        await self.start_meters(pairs, profiles(self.seed))
        control = self.control
        shuffled = list(CLASSES)
        random.Random(self.seed).shuffle(shuffled)
        remap = dict(zip(CLASSES, shuffled))
        rewrite = with_classes(pairs, {rule.rule_id: remap[action.rate_class] for rule, action in pairs})
        ids = [rule.rule_id for rule, _ in pairs]
        hot = ids[:HOT_RULES]
        rng = self.rng

        def make_keys(count):
            return [
                self.maker.key(rng.choice(hot if rng.random() < HOT_SHARE else ids), rng.randint(*FRAMES))
                for _ in range(count)
            ]

        passes = await control.read(regs.METER_SWEEP)
        traffic = self.start_traffic(make_keys)
        await wait_cycles(self.dut, 100)
        start = cycle_now()
        image = await self.write_tree(rewrite, self.region)
        written = cycle_now()
        await self.switch(image)
        await wait_cycles(self.dut, AFTER_COMMIT)

        # the sweep takes the one free cycle in eight, so a pass ends under full load
        while (await control.read(regs.METER_SWEEP) - passes) % (1 << 32) < 1:
            assert cycle_now() - start < SWEEP_LIMIT, "no sweep pass ended at full load"
            await wait_cycles(self.dut, 64)
        end = cycle_now()
        swept = (await control.read(regs.METER_SWEEP) - passes) % (1 << 32)
        await traffic.stop()
        await settle(self, 16)

        faults = full_rate_faults(self.env.keys.monitor.cycles, start, end)
        assert not faults, f"{len(faults)} windows without seven beats, first at {faults[0]}"
        check_every_latency(self.env.scoreboard)
        scoreboard = self.env.scoreboard
        assert set(scoreboard.latencies) == {LATENCY}, f"latencies {dict(scoreboard.latencies)}"
        keys = len(scoreboard.lane_accepts)
        assert scoreboard.checked == keys, f"{keys} keys accepted, {scoreboard.checked} results"
        unmetered = [entry for entry in self.log.entries if not entry.metered]
        assert not unmetered, f"{len(unmetered)} results not metered, first accepted in cycle {unmetered[0].cycle}"
        span = [accept for accept in scoreboard.accepted if start <= accept.cycle <= end]
        span_keys = sum(len(accept.lanes) for accept in span)
        colors = self.log.colors(start, end + 1)
        assert all(colors), f"colors in the span {colors}, expected every one"
        print(
            f"meter_full_rate lanes={self.lanes} cycles={end - start} image_cycles={written - start} "
            f"beats={len(span)} keys={span_keys} results={scoreboard.checked} drops={keys - scoreboard.checked} "
            f"latency={sorted(scoreboard.latencies)} green={colors[0]} yellow={colors[1]} red={colors[2]} "
            f"sweep_passes={swept}",
            flush=True,
        )
        await self.finish_meters()
        coverage.require_bins("sk.key.family", ["ipv4", "ipv6"], self.coverage_start)
