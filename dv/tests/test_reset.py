import cocotb
import pyuvm
from cocotb.triggers import RisingEdge
from reset_helpers import reset_with_access
from skmodel import rulegen

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control
from env.result_agent import random_ready

RULE_SET = "acl-small-41"
IDLE_CYCLES = 50


@pyuvm.test()
class ResetUnderTraffic(SkBaseTest):
    """Reset in mid-traffic, in mid-update and while idle, each followed by an access
    on every port in the first cycle after reset ends."""

    async def body(self):
        self.control = Control(self.env)
        await self.wait_init()
        self.pairs = rulegen.generate(RULE_SET, id_space=self.parameters["RULES"])
        image = await self.install()
        pool = rulegen.key_mix(self.pairs, [image], 600, self.seed)
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))

        # reset in mid-traffic, with results queued behind back-pressure
        self.env.results.ready.pattern = random_ready(0.5, self.seed)
        await wait_cycles(self.dut, 400)
        coverage.sample_reset_during("traffic")
        await reset_with_access(self)
        traffic = await self.install_quiet(traffic, pool)
        await wait_cycles(self.dut, 300)

        # reset in mid-update, with an image burst in progress
        bounds = self.control.region_bounds(0, 1, 2)
        await self.control.set_bounds(0, 1, bounds)
        update = cocotb.start_soon(self.partial_image(image, 1))
        while not self.env.image.bursts or self.env.image.bursts[-1].b_cycle >= 0:
            await RisingEdge(self.dut.clk)
        await wait_cycles(self.dut, 3)
        coverage.sample_reset_during("update")
        await reset_with_access(self)
        await update
        traffic = await self.install_quiet(traffic, pool)
        await wait_cycles(self.dut, 300)

        await traffic.stop()
        await self.drain()

        # reset while idle: nothing in flight, queued or being written
        await wait_cycles(self.dut, IDLE_CYCLES)
        scoreboard = self.env.scoreboard
        assert not scoreboard.pending, (
            f"{len(scoreboard.pending)} keys in flight before the idle reset"
        )
        assert all(
            burst.b_cycle >= 0 or burst.discarded for burst in self.env.image.bursts
        ), "image burst still open before the idle reset"
        assert self.dut.res_tvalid.value == 0, "result offered before the idle reset"
        checked = scoreboard.checked
        coverage.sample_reset_during("idle")
        await reset_with_access(self)
        await self.install()
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))
        await wait_cycles(self.dut, 300)
        await traffic.stop()
        await self.drain()
        assert scoreboard.checked > checked, "no result checked after the idle reset"

        coverage.require_bins(
            "sk.reset.first_access",
            ["key", "result", "image_write", "image_read", "csr_write", "csr_read"],
            self.coverage_start,
        )
        coverage.require_bins("sk.reset.during", ["idle", "traffic", "update"], self.coverage_start)

    async def install(self):
        bounds = self.control.region_bounds(0, 0, 2)
        await self.control.set_bounds(0, 0, bounds)
        image = await self.control.load_tree(self.pairs, 0, 0, bounds)
        await self.control.arm(0, 0, image.descriptor)
        await self.control.commit_ok(0, 0b1)
        return image

    async def install_quiet(self, traffic, pool):
        """Installs the tree with no keys running, then starts them again."""
        await traffic.stop()
        await self.install()
        return self.start_traffic(lambda count: self.rng.choices(pool, k=count))

    async def partial_image(self, image, region):
        for address, data in image.writes():
            address = address & ~(0x7F << 27) | region << 27
            if await self.env.image.write(address, data) is None:
                return
