import cocotb
import pyuvm
from cocotb.triggers import RisingEdge
from skmodel import regs, rulegen
from skmodel.builder import image_address
from skmodel.fields import TARGET_CUT0

from env import coverage
from env.axi_agents import OKAY, SLVERR
from env.base_test import SkBaseTest
from env.clocking import cycle_now, wait_cycles
from env.control import Control
from env.first_access import RawCsrAccess
from env.result_agent import always_ready, random_ready

RULE_SET = "acl-small-41"
RESET_CYCLES = 8
IRQ_MASK = regs.INT_IMAGE_ERROR
# a CSR transfer offered in the first cycle after reset is taken within this many cycles
CSR_TAKE_LIMIT = 1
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
        await self.reset_with_access()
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
        await self.reset_with_access()
        await update
        await self.install()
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
        await self.reset_with_access()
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

    async def partial_image(self, image, region):
        for address, data in image.writes():
            address = address & ~(0x7F << 27) | region << 27
            if await self.env.image.write(address, data) is None:
                return

    async def reset_with_access(self):
        dut = self.dut
        key_waiting = dut.key_tvalid.value == 1
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        await wait_cycles(dut, RESET_CYCLES)

        # accesses on every port in the first cycle after reset
        self.env.results.ready.pattern = always_ready
        dut.res_tready.value = 1
        csr = RawCsrAccess(dut, self.env.csr.master, (regs.INT_ENABLE, IRQ_MASK), regs.STATUS)
        csr.drive()
        dut.rst_n.value = 1
        first = cycle_now() + 1
        self.env.reset_seen(first)
        address = image_address(TARGET_CUT0, 0, 0, 0)
        image_write = cocotb.start_soon(self.env.image.write(address, bytes(16)))
        image_read = cocotb.start_soon(self.env.image.read(address, 32, arid=3))

        await csr.finish()
        assert (
            csr.cycles["aw"] - first < CSR_TAKE_LIMIT and csr.cycles["w"] - first < CSR_TAKE_LIMIT
        ), f"CSR write offered at reset end taken in cycles {csr.cycles}"
        assert (
            csr.cycles["ar"] - first < CSR_TAKE_LIMIT
        ), f"CSR read taken in cycle {csr.cycles['ar']}"
        assert csr.bresp == OKAY, f"INT_ENABLE write after reset answered {csr.bresp}"
        assert (
            csr.rresp == OKAY and not csr.rdata & regs.STATUS_INIT_DONE
        ), f"STATUS read in the first cycle after reset gave {csr.rdata:#x}, resp {csr.rresp}"
        coverage.sample_reset_first_access("csr_write")
        coverage.sample_reset_first_access("csr_read")
        coverage.sample_reset_first_access("result")
        if key_waiting:
            coverage.sample_reset_first_access("key")

        # nothing enters the key or image port before initialization ends
        not_done = first
        while True:
            value, resp = await self.env.csr.read(regs.STATUS)
            assert resp == OKAY
            if value & regs.STATUS_INIT_DONE:
                break
            not_done = cycle_now()
            await wait_cycles(dut, 16)
        early_keys = [cycle for cycle in self.env.keys.monitor.cycles if first <= cycle <= not_done]
        assert not early_keys, f"key accepted in cycle {early_keys[0]} before INIT_DONE"

        # every register is back at its reset value, so bounds are empty
        resp = await image_write
        burst = next(burst for burst in self.env.image.bursts if burst.aw_cycle >= first)
        assert (
            burst.aw_cycle > not_done
        ), f"image address taken in cycle {burst.aw_cycle} during initialization"
        assert resp == SLVERR, f"image write with empty bounds after reset answered {resp}"
        read = await image_read
        assert int(read.resp) == SLVERR and not any(
            read.data
        ), "image read not answered with SLVERR"
        coverage.sample_reset_first_access("image_write")
        coverage.sample_reset_first_access("image_read")
        assert await self.control.read(regs.INT_ENABLE) == IRQ_MASK
        assert await self.control.read(regs.INT_STATUS) & regs.INT_IMAGE_ERROR
        assert dut.irq.value == 1, "interrupt low with IMAGE_ERROR set and enabled"
        await self.control.write(regs.INT_STATUS, regs.INT_IMAGE_ERROR)
        await wait_cycles(dut, 2)
        assert dut.irq.value == 0, "interrupt high after INT_STATUS was cleared"
        assert await self.control.read(regs.COMMIT_STATUS) == 0
        assert await self.control.counter(regs.COUNT_COMMIT_REFUSALS) == 0
        state, pending = await self.control.region_state(0, 1)
        assert (state, pending) == (0, 0), f"region 1 state {state} with {pending} rows after reset"
