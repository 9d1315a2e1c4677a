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


@pyuvm.test()
class ResetUnderTraffic(SkBaseTest):
    """Reset in mid-traffic and in mid-update, each followed by an access on every
    port in the first cycle after reset ends."""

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
        await self.install()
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
        await self.install()
        await wait_cycles(self.dut, 300)

        await traffic.stop()
        await self.drain()
        coverage.require_bins(
            "sk.reset.first_access",
            ["key", "result", "image_write", "image_read", "csr_write", "csr_read"],
            self.coverage_start,
        )
        coverage.require_bins("sk.reset.during", ["traffic", "update"], self.coverage_start)

    async def install(self):
        bounds = self.control.region_bounds(0, 0, 2)
        await self.control.set_bounds(0, 0, bounds)
        image = await self.control.load_tree(self.pairs, 0, 0, bounds)
        await self.control.arm(0, 0, image.descriptor)
        await self.control.commit_ok(0, 0b1)
        return image

    async def partial_image(self, image, region):
        for address, data in image.writes():
            address = address & ~(0x7F << 27) | region << 27
            if await self.env.image.write(address, data) is None:
                return
