import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import linear_search
from skmodel.refmodel import Statistics
from update_helpers import check_every_latency

from env.base_test import SkBaseTest, full_rate_faults
from env.clocking import wait_cycles
from env.control import Control
from env.stats_backdoor import BYTE_BITS, PACKET_BITS, StatsBackdoor, locate_counters

RULE_SET = "fw-small-511"
LONG_FRAMES = (60_000, 65_535)
CALIBRATION_KEYS = 9
KEYS_PER_RULE = 150
SETTLE = 16
CLEARED_KEYS = 40


def set_field(word, offset, bits, value):
    mask = (1 << bits) - 1
    return word & ~(mask << offset) | (value & mask) << offset


@pyuvm.test()
class StatsSaturation(SkBaseTest):
    """Both counters of a few rules preloaded close to their maximum, then hit at the
    full admission rate past it: the snapshots return the saturated values and flags
    and clear them."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        rules = self.parameters["RULES"]
        model = self.reference.model
        backdoor = StatsBackdoor(self.dut.u_dut.u_stats, rules)
        self.logger.info(f"statistics RAM at {backdoor.path()}, {backdoor.width} bits a row")
        bounds = control.region_bounds(0, 0, 2)
        await control.set_bounds(0, 0, bounds)
        pairs = rulegen.generate(RULE_SET, id_space=rules)
        image = await control.load_tree(pairs, 0, 0, bounds)
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)
        await control.write(regs.INT_ENABLE, regs.INT_STATS_SATURATED)

        # long-frame keys grouped by the rule that wins them
        winners = {}
        for key in rulegen.hit_keys(pairs, 4000, self.seed):
            long_key = key.replace(frame_length=self.rng.randint(*LONG_FRAMES))
            best = linear_search(image.rules, long_key)
            if best is not None:
                winners.setdefault(best[0].rule_id, []).append(long_key)
        ranked = sorted(winners, key=lambda rule_id: (-len(winners[rule_id]), rule_id))
        calibration, packet_rule, byte_rule, both_rule = ranked[:4]
        assert len(winners[both_rule]) >= 10, "too few long-frame keys for the fourth rule"

        # the counter fields of a row, found from hits that the model counted
        keys = self.rng.choices(winners[calibration], k=CALIBRATION_KEYS)
        await self.send_keys([(key, key.to_int()) for key in keys])
        await self.drain()
        await wait_cycles(self.dut, SETTLE)
        packets, octets, _, _ = model.statistics.counters[calibration]
        word = backdoor.read(calibration)
        packet_offset, byte_offset = locate_counters(word, backdoor.width, packets, octets)
        print(
            f"statistics_row packets_at={packet_offset} bytes_at={byte_offset} "
            f"width={backdoor.width}",
            flush=True,
        )
        assert await control.snapshot(calibration) == model.statistics.snapshot(calibration)

        # preload close to the limits, each crossed about halfway through the run
        plans = {
            rule_id: self.rng.choices(winners[rule_id], k=KEYS_PER_RULE)
            for rule_id in (packet_rule, byte_rule, both_rule)
        }
        octets_of = {
            rule_id: sum(key.frame_length for key in plan) for rule_id, plan in plans.items()
        }
        preload = {
            packet_rule: (Statistics.PACKET_MAX - KEYS_PER_RULE // 2, 0),
            byte_rule: (0, Statistics.BYTE_MAX - octets_of[byte_rule] // 2),
            both_rule: (
                Statistics.PACKET_MAX - KEYS_PER_RULE // 3,
                Statistics.BYTE_MAX - octets_of[both_rule] // 2,
            ),
        }
        for rule_id, (packets, octets) in preload.items():
            word = backdoor.read(rule_id)
            assert word == 0, f"row {rule_id} holds {word:#x} before the preload"
            word = set_field(word, packet_offset, PACKET_BITS, packets)
            word = set_field(word, byte_offset, BYTE_BITS, octets)
            backdoor.write(rule_id, word)
            model.statistics.preload(rule_id, packets, octets)
        await wait_cycles(self.dut, SETTLE)
        for rule_id in preload:
            assert backdoor.read(rule_id) != 0, f"preload of row {rule_id} did not hold"

        # every rule's hits interleaved at the full admission rate
        mixed = [key for plan in plans.values() for key in plan]
        self.rng.shuffle(mixed)
        first = len(self.env.keys.monitor.cycles)
        await self.send_keys([(key, key.to_int()) for key in mixed])
        await self.drain()
        cycles = self.env.keys.monitor.cycles[first:]
        faults = full_rate_faults(cycles, cycles[0], cycles[-1])
        assert not faults, f"{len(faults)} windows without seven keys, first at {faults[0]}"
        check_every_latency(self.env.scoreboard)

        # snapshots return the saturated counters and flags, then find them clear
        expected_flags = {
            packet_rule: (True, False),
            byte_rule: (False, True),
            both_rule: (True, True),
        }
        for rule_id in preload:
            expected = model.statistics.snapshot(rule_id)
            assert expected[2:] == expected_flags[rule_id], f"rule {rule_id} model {expected}"
            actual = await control.snapshot(rule_id)
            print(f"saturated rule={rule_id} snapshot={actual}", flush=True)
            assert actual == expected, f"rule {rule_id} snapshot {actual}, model {expected}"
        assert await control.read(regs.INT_STATUS) & regs.INT_STATS_SATURATED
        assert self.dut.irq.value == 1, "interrupt low with STATS_SATURATED set and enabled"
        for rule_id in preload:
            actual = await control.snapshot(rule_id)
            expected = model.statistics.snapshot(rule_id)
            assert actual == expected, f"rule {rule_id} after the clear {actual}, model {expected}"
        await control.write(regs.INT_STATUS, regs.INT_STATS_SATURATED)
        await wait_cycles(self.dut, 2)
        assert self.dut.irq.value == 0, "interrupt high after STATS_SATURATED was cleared"

        # the cleared counters count again from zero
        keys = self.rng.choices(winners[both_rule], k=CLEARED_KEYS)
        await self.send_keys([(key, key.to_int()) for key in keys])
        await self.drain()
        expected = model.statistics.snapshot(both_rule)
        assert expected[0] == CLEARED_KEYS
        assert await control.snapshot(both_rule) == expected
        assert not await control.read(regs.INT_STATUS) & regs.INT_STATS_SATURATED
