import pyuvm
from skmodel import rulegen
from skmodel.builder import build_tree, image_address
from skmodel.fields import TARGET_CUT0
from skmodel.refmodel import LATENCY
from update_helpers import (
    HELD_WINDOW,
    Pool,
    check_commit_ack,
    check_every_latency,
    check_retired_write,
    write_bursts,
)

from env import coverage
from env.axi_agents import DECERR, OKAY
from env.base_test import SkBaseTest, switching_keys
from env.clocking import wait_cycles
from env.control import Control

PROFILE = 0
UPDATES = 5
# keys fill the pipeline before each commit
SETTLE = 100


@pyuvm.test()
class LastFreeRegion(SkBaseTest):
    """With two regions and one profile, each update writes the region that the previous
    commit has just retired: its first image write is held until that region drains,
    then the image lands and commits."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        regions = self.parameters["REGIONS"]
        assert regions == 2, "the last free region needs REGIONS=2"
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])

        # a third region does not exist
        resp = await self.env.image.write(image_address(TARGET_CUT0, 0, regions, 0), bytes(16))
        assert resp == DECERR, f"write to region {regions} answered {resp}"

        sets = [
            rulegen.generate(f"acl-small-{281 + index}", id_space=rules)
            for index in range(UPDATES + 1)
        ]
        image = await control.load_tree(sets[0], 0, 0, bounds[0])
        await control.arm(PROFILE, 0, image.descriptor)
        await control.commit_ok(PROFILE, 0b1)
        active = 0

        keys = []
        for index, pairs in enumerate(sets):
            keys += rulegen.hit_keys(pairs, 150, f"{self.seed}/{index}", PROFILE)
        pool = Pool(self.rng, keys)
        traffic = self.start_traffic(pool.draw)
        await wait_cycles(self.dut, SETTLE)

        points = []
        waits = []
        point = None
        for index in range(1, UPDATES + 1):
            target = active ^ 1
            image = build_tree(
                sets[index], geometry.leaf_size, geometry, bounds[target], region=target, pipeline=0
            )
            count = len(self.env.image.bursts)
            writes = image.writes()
            responses = await write_bursts(self.env, writes[:1])

            # the rest of the image lands while no key runs
            await traffic.stop()
            responses += await write_bursts(self.env, writes[1:])
            assert all(
                resp == OKAY for resp in responses
            ), f"update {index}: image bursts answered {responses}"
            self.reference.image_written(image)

            first = self.env.image.bursts[count]
            if point is not None:
                waits.append(check_retired_write(self, first, point, index))

            traffic = self.start_traffic(pool.draw)
            await wait_cycles(self.dut, SETTLE)
            await control.arm(PROFILE, 0, image.descriptor)
            record = await control.commit_ok(PROFILE, 0b1)
            check_commit_ack(record)
            point = record.b_cycle
            points.append(point)
            active = target

        await wait_cycles(self.dut, 3 * LATENCY)
        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)

        held = [taken for offered, taken in waits if offered < HELD_WINDOW]
        assert len(held) == len(waits), f"updates offered too late to meet the drain: {waits}"
        for point in points:
            assert switching_keys(
                self.reference, self.env.scoreboard.accepted, point, LATENCY
            ), f"no key near the commit point {point} saw the new image"
        coverage.require_bins("sk.image.held_release", ["held"], self.coverage_start)
