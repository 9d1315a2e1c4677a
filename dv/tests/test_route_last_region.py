import pyuvm
from skmodel import rulegen
from skmodel.builder import image_address
from skmodel.fields import TARGET_CUT0
from skmodel.refmodel import LATENCY
from route_update_helpers import switching
from update_helpers import (
    HELD_WINDOW,
    Pool,
    check_commit_ack,
    check_every_latency,
    check_retired_write,
)

from env import coverage
from env.axi_agents import SLVERR
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

ROUTE_PROFILE = 0
TREE_PROFILE = 1
TREE_REGION = 2
UPDATES = 5
ROUTES = 150
RULE_SET = "fw-small-201"


@pyuvm.test()
class RouteLastRegion(SkBaseTest):
    """A route table takes the last free regions of the last pipeline beside a
    rule tree, so every update of the table writes the region that the previous
    route commit has just retired: its first image write is held until that
    region drains, then the table lands and is committed."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        rules = self.parameters["RULES"]
        regions = self.parameters["REGIONS"]
        last = self.parameters["TREES"] - 1
        assert regions == 3, "the last free region needs REGIONS=3"
        bounds = [control.region_bounds(last, region, regions) for region in range(regions)]
        for region in range(regions):
            await control.set_bounds(last, region, bounds[region])

        pairs = rulegen.generate(RULE_SET, id_space=rules // 2, catch_all=False)
        tree = await control.load_tree(pairs, last, TREE_REGION, bounds[TREE_REGION])
        await control.arm(TREE_PROFILE, last, tree.descriptor)
        await control.commit_ok(TREE_PROFILE, 1 << last)

        sets = [
            rulegen.route_set(
                f"{self.seed}/{index}", "ipv4", ROUTES, default_route=index % 2 == 1,
                host_routes=True, id_space=rules, first_id=rules // 2 + index * ROUTES,
            )
            for index in range(UPDATES + 1)
        ]
        image = await control.load_route_table(sets[0], 0, bounds[0])
        await control.arm_route(0, image.descriptor)
        await control.commit_route_ok(0)
        await control.route_select(ROUTE_PROFILE, 0, None)
        await control.default_next_hop(ROUTE_PROFILE, 0x77)
        await control.commit_ok(ROUTE_PROFILE, 0, spill=True)
        active = 0

        keys = rulegen.hit_keys(pairs, 200, f"{self.seed}/tree", TREE_PROFILE)
        for index, entries in enumerate(sets):
            keys += rulegen.route_keys(entries, 120, f"{self.seed}/{index}", ROUTE_PROFILE, "ipv4")
        keys += rulegen.random_keys(100, f"{self.seed}/random", ROUTE_PROFILE)
        traffic = self.start_traffic(Pool(self.rng, keys).draw)
        await wait_cycles(self.dut, 100)

        points = []
        waits = []
        point = None
        for index in range(1, UPDATES + 1):
            target = active ^ 1

            count = len(self.env.image.bursts)
            image = await control.load_route_table(sets[index], target, bounds[target])
            first = self.env.image.bursts[count]
            if point is not None:
                waits.append(check_retired_write(self, first, point, index))

            # the live table and the rule tree refuse writes
            for region in (active, TREE_REGION):
                row = bounds[region].range(TARGET_CUT0)[0]
                address = image_address(TARGET_CUT0, last, region, row)
                resp = await self.env.image.write(address, bytes(16))
                assert (
                    resp == SLVERR
                ), f"update {index}: write to ACTIVE region {region} answered {resp}"

            await control.arm_route(0, image.descriptor)
            record = await control.commit_route_ok(0)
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
        accepted = self.env.scoreboard.accepted
        for point in points:
            near = [
                accept
                for accept in accepted
                if abs(accept.cycle - point) <= LATENCY and accept.key.profile == ROUTE_PROFILE
            ]
            assert any(
                switching(self.reference, accept.key, point) for accept in near
            ), f"no key near the route commit point {point} saw the new table"
        coverage.require_bins("sk.image.held_release", ["held"], self.coverage_start)
