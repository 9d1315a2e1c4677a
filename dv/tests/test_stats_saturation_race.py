import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import linear_search
from update_helpers import check_every_latency

from env.base_test import SkBaseTest, full_rate_faults
from env.clocking import cycle_now, wait_cycles
from env.control import Control

RULE_SET = "acl-small-501"
LONG_FRAMES = (60_000, 65_535)
SNAPSHOTS = 12
GAP = 90


@pyuvm.test()
class StatsSaturationRace(SkBaseTest):
    """Long frames hit one rule in every admitted cycle while snapshots of that rule
    are taken, and the snapshots add up to the model's hits and bytes."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        bounds = control.region_bounds(0, 0, 2)
        await control.set_bounds(0, 0, bounds)
        pairs = rulegen.generate(RULE_SET, id_space=self.parameters["RULES"])
        image = await control.load_tree(pairs, 0, 0, bounds)
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)
        await control.write(regs.INT_ENABLE, regs.INT_STATS_SATURATED)

        # long-frame keys that one rule wins
        winners = {}
        for key in rulegen.hit_keys(pairs, 3000, self.seed):
            long_key = key.replace(frame_length=self.rng.randint(*LONG_FRAMES))
            for candidate in (long_key, key):
                best = linear_search(image.rules, candidate)
                if best is not None:
                    winners.setdefault(best[0].rule_id, []).append(candidate)
                    break
        hot = max(winners, key=lambda rule_id: sum(k.frame_length for k in winners[rule_id]))
        keys = winners[hot]
        long_share = sum(k.frame_length >= LONG_FRAMES[0] for k in keys) / len(keys)
        self.logger.info(f"rule {hot}: {len(keys)} keys, {long_share:.0%} with long frames")

        # snapshots while the hits go on
        traffic = self.start_traffic(lambda count: self.rng.choices(keys, k=count))
        await wait_cycles(self.dut, 100)
        start = cycle_now()
        taken = [0, 0]
        for _ in range(SNAPSHOTS):
            packets, octets, packet_flag, byte_flag = await control.snapshot(hot)
            assert not packet_flag and not byte_flag, f"rule {hot} saturated after {packets} hits"
            taken[0] += packets
            taken[1] += octets
            await wait_cycles(self.dut, GAP)
        end = cycle_now()
        await traffic.stop()
        await self.drain()

        packets, octets, packet_flag, byte_flag = await control.snapshot(hot)
        expected = self.reference.model.statistics.snapshot(hot)
        total = (taken[0] + packets, taken[1] + octets, packet_flag, byte_flag)
        assert total == expected, f"rule {hot}: snapshots add to {total}, model {expected}"
        assert taken[0] > 0, "no hit reached a snapshot taken under traffic"
        check_every_latency(self.env.scoreboard)
        faults = full_rate_faults(self.env.keys.monitor.cycles, start, end)
        assert not faults, f"{len(faults)} windows without seven keys, first at {faults[0]}"
        assert not await control.read(regs.INT_STATUS) & regs.INT_STATS_SATURATED
        assert self.dut.irq.value == 0, "interrupt raised with no counter saturated"
        self.logger.info(f"rule {hot}: {total[0]} packets, {total[1]} bytes")
