import pyuvm
from skmodel import regs, rulegen
from update_helpers import check_every_latency

from env.base_test import SkBaseTest, full_rate_faults
from env.clocking import cycle_now, wait_cycles
from env.control import Control

LIVE_SET = "acl-small-201"
REWRITE_SET = "acl6-small-202"
SCRUB_INTERVAL = 1
# one pass reads every row of the deepest memory, one row a round
PASS_LIMIT = 60_000
BEFORE_REWRITE = 1_500
POLL = 500


def scrub_word(enable, interval):
    return int(enable) | interval << 16


@pyuvm.test()
class ScrubUnderLoad(SkBaseTest):
    """The scrubber runs through whole passes while keys arrive at the full admission
    rate and a tree is rewritten and committed, with no error seen and L unchanged."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        rules = self.parameters["RULES"]
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
        live = rulegen.generate(LIVE_SET, id_space=rules)
        rewrite = rulegen.generate(REWRITE_SET, id_space=rules)
        image = await control.load_tree(live, 0, 0, bounds[0])
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)

        pool = rulegen.hit_keys(live, 400, self.seed)
        pool += rulegen.hit_keys(rewrite, 400, self.seed + 1)
        pool += rulegen.random_keys(200, self.seed + 2)
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))
        await wait_cycles(self.dut, 200)
        start = cycle_now()
        passes_before = await control.read(regs.SCRUB_PASSES)
        await control.write(regs.SCRUB_CONTROL, scrub_word(True, SCRUB_INTERVAL))
        assert await control.read(regs.SCRUB_CONTROL) == scrub_word(True, SCRUB_INTERVAL)

        # rewrite and commit with the scrubber running
        await wait_cycles(self.dut, BEFORE_REWRITE)
        new_image = await control.load_tree(rewrite, 0, 1, bounds[1])
        await control.arm(0, 0, new_image.descriptor)
        commit = await control.commit_ok(0, 0b1)
        assert commit.b_cycle > start

        # run until at least one whole pass has ended
        while True:
            passes = await control.read(regs.SCRUB_PASSES)
            if passes > passes_before:
                break
            assert cycle_now() - start < PASS_LIMIT, (
                f"SCRUB_PASSES still {passes} after {cycle_now() - start} cycles"
            )
            await wait_cycles(self.dut, POLL)
        end = cycle_now()
        await traffic.stop()
        await control.write(regs.SCRUB_CONTROL, scrub_word(False, SCRUB_INTERVAL))
        await self.drain()

        scoreboard = self.env.scoreboard
        check_every_latency(scoreboard)
        faults = full_rate_faults(self.env.keys.monitor.cycles, start, end)
        assert not faults, f"{len(faults)} windows without seven keys, first at {faults[0]}"
        for counter in (regs.COUNT_CORRECTED, regs.COUNT_UNCORRECTABLE, regs.COUNT_LOST_REPORTS):
            value = await control.counter(counter)
            assert value == 0, f"counter {counter} is {value} with no error injected"
        assert await control.read(regs.UE_LOG_STATUS) == 0, "UE_LOG holds entries"
        assert not await control.read(regs.CORR_LAST) >> 31, "CORR_LAST valid with no error"
        status = await control.read(regs.INT_STATUS)
        assert not status & (regs.INT_UNCORRECTABLE | regs.INT_LOG_OVERFLOW), (
            f"INT_STATUS {status:#x}"
        )
        keys = sum(1 for accept in scoreboard.accepted if start <= accept.cycle <= end)
        latency = sorted(scoreboard.latencies)[0]
        passes -= passes_before
        print(f"scrub_keys={keys} scrub_passes={passes} latency={latency}", flush=True)
