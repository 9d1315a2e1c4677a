import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import image_address
from skmodel.fields import TARGET_ACTION
from skmodel.geometry import MEMORY_ID_ACTION
from update_helpers import (
    FREE_PERIOD,
    SCRUB_TURN,
    NetworkMonitor,
    Pool,
    check_every_latency,
    memory_readers,
    tree_hit_keys,
)

from env.axi_agents import OKAY
from env.base_test import SkBaseTest, full_rate_faults
from env.clocking import cycle_now, wait_cycles
from env.control import Control

LIVE_SET = "acl-small-611"
SHORT_ROWS = 64
LONG_ROWS = 256
SETTLE = 120
# the head and the row assembly add a fixed delay that two burst lengths cancel, and
# the phase of the first free cycle moves each duration by at most one free cycle
PHASE_SLACK = 2
TURN_WINDOW = SCRUB_TURN + 1


@pyuvm.test()
class ImageRate(SkBaseTest):
    """Rows of a long action burst land in every free cycle of the action memory at full
    load, and in at least 15 of 16 free cycles with the scrubber running."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
        live = rulegen.generate(LIVE_SET, id_space=self.parameters["RULES"])
        image = await control.load_tree(live, 0, 0, bounds[0])
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)

        # keys that all win a tree rule, so every key reads the action memory
        keys = tree_hit_keys(self.reference, rulegen.hit_keys(live, 800, self.seed), cycle_now())
        assert len(keys) > 200, f"only {len(keys)} keys win a tree rule"
        assert MEMORY_ID_ACTION in memory_readers(image, keys, geometry)
        monitor = NetworkMonitor(self.dut, [MEMORY_ID_ACTION]).start()
        traffic = self.start_traffic(Pool(self.rng, keys).draw)
        await wait_cycles(self.dut, SETTLE)

        first_row = bounds[1].range(TARGET_ACTION)[0]
        address = image_address(TARGET_ACTION, 0, 1, first_row)
        figures = {}
        for scrub in (False, True):
            await control.write(regs.SCRUB_CONTROL, (1 | 1 << 16) if scrub else 0)
            await wait_cycles(self.dut, SETTLE)
            durations = {}
            for rows in (SHORT_ROWS, LONG_ROWS, SHORT_ROWS, LONG_ROWS):
                data = bytes(self.rng.getrandbits(8) for _ in range(16 * rows))
                count = len(self.env.image.bursts)
                resp = await self.env.image.write(address, data)
                assert resp == OKAY, f"action burst of {rows} rows answered {resp}"
                burst = self.env.image.bursts[count]
                durations.setdefault(rows, []).append(burst.b_cycle - burst.w_cycles[0])
                faults = full_rate_faults(
                    self.env.keys.monitor.cycles, burst.aw_cycle - 40, burst.b_cycle
                )
                assert not faults, f"key load not full during the burst, first {faults[0]}"
                if rows == LONG_ROWS:
                    landed = monitor.reports(
                        MEMORY_ID_ACTION, "landed", burst.aw_cycle, burst.b_cycle
                    )
                    assert len(landed) == rows, f"{len(landed)} landed reports for {rows} rows"
                    self.check_landed(landed, scrub)
            spans = [sum(durations[rows]) / len(durations[rows]) for rows in (SHORT_ROWS, LONG_ROWS)]
            rate = (LONG_ROWS - SHORT_ROWS) * FREE_PERIOD / (spans[1] - spans[0])
            figures[scrub] = rate
            print(f"image_rate_scrub{int(scrub)}={rate:.4f} durations={durations}", flush=True)

        await control.write(regs.SCRUB_CONTROL, 0)
        await traffic.stop()
        await monitor.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)

        difference = LONG_ROWS - SHORT_ROWS
        slack = difference / (difference + PHASE_SLACK)
        assert figures[False] >= slack, (
            f"{figures[False]:.4f} rows per free cycle with scrubbing off, expected 1"
        )
        assert figures[True] >= SCRUB_TURN / TURN_WINDOW * slack, (
            f"{figures[True]:.4f} rows per free cycle with scrubbing on, expected 15/16"
        )

    def check_landed(self, landed, scrub):
        gaps = [later - earlier for earlier, later in zip(landed, landed[1:])]
        if not scrub:
            wrong = [(index, gap) for index, gap in enumerate(gaps) if gap != FREE_PERIOD]
            assert not wrong, f"rows landed with gaps other than one free cycle: {wrong[:8]}"
            return
        assert all(gap % FREE_PERIOD == 0 for gap in gaps), f"rows landed off the free cycles: {gaps}"
        window = TURN_WINDOW * FREE_PERIOD
        short = []
        for index, start in enumerate(landed):
            if start + window > landed[-1]:
                break
            count = sum(1 for cycle in landed[index:] if cycle < start + window)
            if count < SCRUB_TURN:
                short.append((start, count))
        assert not short, f"windows of 16 free cycles with fewer than 15 rows: {short[:4]}"
        rate = (len(landed) - 1) * FREE_PERIOD / (landed[-1] - landed[0])
        print(f"landed_rate_scrub1={rate:.4f} skipped_free_cycles={sum(gap // FREE_PERIOD - 1 for gap in gaps)}", flush=True)
