import cocotb
import pyuvm
from cocotb.triggers import FallingEdge
from reset_helpers import reset_with_access
from skmodel import builder, regs, rulegen
from skmodel.fields import RESET_ACTION_WORD
from skmodel.refmodel import LATENCY
from route_update_helpers import (
    RouteLog,
    Sideband,
    check_route_counters,
    commit_route,
    expect_refused,
)
from update_helpers import Pool, wait_until

from env import coverage
from env.axi_agents import OKAY
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

SLOTS = 4
ROUTES = 250
ROUTE_PROFILE = 0
SHARING_PROFILE = 1
# regions of the last pipeline: the two tables, the next IPv4 version and a burst in progress
IPV4_REGION = 0
IPV6_REGION = 1
NEXT_REGION = 2
BURST_REGION = 3
HANDSHAKE_LIMIT = 200
# family and default route of the set held by each region
TABLE_SETS = {
    IPV4_REGION: ("ipv4", False),
    IPV6_REGION: ("ipv6", True),
    NEXT_REGION: ("ipv4", True),
}


@pyuvm.test()
class RouteReset(SkBaseTest):
    """Reset at full load with route tables live, a route commit between its
    handshake and its B and an image burst to a route region in progress, then
    an access on every port in the first cycle after reset, the route registers
    at their reset values and every result with next hop 0 and no route hit
    until the tables are loaded and committed again."""

    async def body(self):
        self.control = control = Control(self.env)
        self.log = RouteLog(self.env.scoreboard)
        await self.wait_init()
        rules = self.parameters["RULES"]
        self.last = self.parameters["TREES"] - 1
        self.bounds = [control.region_bounds(self.last, region, SLOTS) for region in range(SLOTS)]
        self.sets = {
            region: rulegen.route_set(
                f"{self.seed}/{region}", family, ROUTES, default_route=default, host_routes=True,
                id_space=rules, first_id=region * ROUTES,
            )
            for region, (family, default) in TABLE_SETS.items()
        }
        await self.install()
        next_image = await control.load_route_table(
            self.sets[NEXT_REGION], NEXT_REGION, self.bounds[NEXT_REGION]
        )

        profiles = self.parameters["PROFILES"]
        keys = []
        for profile in (ROUTE_PROFILE, SHARING_PROFILE):
            for region, (family, _) in TABLE_SETS.items():
                seed = f"{self.seed}/{profile}/{region}"
                keys += rulegen.route_keys(self.sets[region], 150, seed, profile, family)
        keys += rulegen.random_keys(100, f"{self.seed}/bad", profiles)
        traffic = self.start_traffic(Pool(self.rng, keys).draw)
        await wait_cycles(self.dut, 300)

        # a burst to a FREE route region and a route commit, both open at reset
        burst_image = builder.build_route_table(
            self.sets[IPV4_REGION], self.reference.geometry, self.bounds[BURST_REGION], BURST_REGION
        )
        longest = max(burst_image.writes(), key=lambda write: len(write[1]))
        await control.arm_route(0, next_image.descriptor)
        count = len(self.env.image.bursts)
        burst = cocotb.start_soon(self.env.image.write(*longest))
        await wait_until(
            self.dut,
            lambda: len(self.env.image.bursts) > count,
            HANDSHAKE_LIMIT,
            "burst never taken",
        )
        commit = cocotb.start_soon(self.env.csr.write(regs.COMMIT, regs.COMMIT_ROUTE_WORD(0)))
        await self.commit_handshake()
        coverage.sample_reset_during("traffic")
        coverage.sample_reset_during("update")
        first = await reset_with_access(self)
        assert await commit is None, "the route commit open at reset was answered"
        assert await burst is None, "the image burst open at reset was answered"

        await self.check_reset_values()
        await wait_cycles(self.dut, 200)
        await self.install()
        await wait_cycles(self.dut, 400)
        await traffic.stop()
        await self.drain()

        # until the first commit every result has next hop 0 and no route hit
        commits = [
            write.b_cycle
            for write in self.env.csr.writes
            if write.address == regs.COMMIT and write.resp == OKAY and write.b_cycle >= first
        ]
        early = self.log.between(first, min(commits))
        assert early, "no key accepted between reset and the first commit"
        for cycle, key, _, tuser in early:
            assert tuser == 0, f"key accepted in cycle {cycle} after reset: sideband {tuser:#x}"
        later = self.log.between(min(commits) + LATENCY)
        assert any(
            Sideband.from_int(tuser).route_hit for _, _, _, tuser in later
        ), "no route hit after the tables came back"
        await check_route_counters(control, self.log.between(first))
        coverage.require_bins(
            "sk.reset.first_access",
            ["key", "result", "image_write", "image_read", "csr_write", "csr_read"],
            self.coverage_start,
        )

    async def install(self):
        """Bounds, both tables, the fail next hop and the route selects of the two profiles."""
        control = self.control
        for region in range(SLOTS):
            await control.set_bounds(self.last, region, self.bounds[region])
        for table, region in ((0, IPV4_REGION), (1, IPV6_REGION)):
            image = await control.load_route_table(self.sets[region], region, self.bounds[region])
            await control.arm_route(table, image.descriptor)
            await control.commit_route_ok(table)
        await control.fail_next_hop(0x77)
        await control.route_select(ROUTE_PROFILE, 0, 1)
        await control.default_next_hop(ROUTE_PROFILE, 0x55)
        await control.commit_ok(ROUTE_PROFILE, 0, spill=True)
        await control.route_select(SHARING_PROFILE, 0, None)
        await control.default_next_hop(SHARING_PROFILE, 0x56)
        await control.commit_ok(SHARING_PROFILE, 0, spill=True)

    async def commit_handshake(self):
        """Returns before the clock edge that takes the COMMIT write."""
        dut = self.dut
        for _ in range(HANDSHAKE_LIMIT):
            await FallingEdge(dut.clk)
            if (
                dut.s_csr_awvalid.value == 1
                and dut.s_csr_awready.value == 1
                and int(dut.s_csr_awaddr.value) == regs.COMMIT
            ):
                return
        raise AssertionError("the route commit was never taken")

    async def check_reset_values(self):
        control = self.control
        profiles = self.parameters["PROFILES"]
        for profile in range(profiles):
            for address in (regs.ROUTE_SELECT(profile), regs.DEFAULT_NEXT_HOP(profile)):
                value = await control.read(address)
                assert value == 0, f"register {address:#06x} reads {value:#x} after reset"
        assert await control.read(regs.FAIL_NEXT_HOP) == 0, "FAIL_NEXT_HOP not 0 after reset"
        assert await control.read(regs.FAIL_ACTION) == RESET_ACTION_WORD
        assert await control.read(regs.COMMIT_STATUS) == 0
        for region in range(SLOTS):
            state, pending = await control.region_state(self.last, region)
            assert (state, pending) == (0, 0), (
                f"region {region} in state {state} with {pending} rows after reset"
            )

        # every route descriptor and its armed state are gone
        tables = regs.CONFIG1_ROUTE_TABLES(await control.read(regs.CONFIG1))
        for table in range(tables):
            await expect_refused(
                self, lambda: commit_route(control, table), regs.COMMIT_NOT_ARMED, 0
            )
