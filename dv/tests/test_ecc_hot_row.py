import pyuvm
from skmodel import regs, rulegen
from skmodel.fields import TARGET_SPLIT0, VERDICT_QUEUE, Action
from skmodel.geometry import memory_id

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import cycle_now, wait_cycles
from env.control import Control

RULE_SETS = ("acl-small-101", "acl-small-102")
SPLIT0 = memory_id(0, TARGET_SPLIT0)
SINGLE_POSITION = 17
DOUBLE_POSITIONS = (5, 300)
SETTLE = 600


def inject_word(memory, two_bits):
    return memory | int(two_bits) << 16 | 1 << 31


@pyuvm.test()
class EccHotRow(SkBaseTest):
    """A single-bit error on the root split node that every key reads, then a double-bit
    error in the split node of a tree that goes live."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        rules = self.parameters["RULES"]
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        sets = [rulegen.generate(name, id_space=rules) for name in RULE_SETS]
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
        await control.write(regs.INT_ENABLE, regs.INT_UNCORRECTABLE)

        # single-bit error in the first split node written, the root of every walk
        await control.write(regs.INJECT_POS, SINGLE_POSITION)
        await control.write(regs.INJECT, inject_word(SPLIT0, False))
        image = await control.load_tree(sets[0], 0, 0, bounds[0])
        assert not await control.read(regs.INJECT) >> 31, "injection still armed after the image"
        hot_row = min(row for target, row in image.memory if target == TARGET_SPLIT0)
        assert image.descriptor.pointer.address == hot_row, "the root is not the first split row"
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)

        pool = rulegen.hit_keys(sets[0], 300, self.seed) + rulegen.hit_keys(sets[1], 300, self.seed)
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))
        await wait_cycles(self.dut, SETTLE)
        corrected = await control.counter(regs.COUNT_CORRECTED)
        assert corrected >= 1, "no corrected error counted on the hot row"
        last = await control.read(regs.CORR_LAST)
        assert last >> 31 and (last >> 16 & 0x7F, last & 0xFFFF) == (
            SPLIT0,
            hot_row,
        ), f"CORR_LAST {last:#x}, expected memory {SPLIT0:#x} row {hot_row}"
        await wait_cycles(self.dut, SETTLE)
        again = await control.counter(regs.COUNT_CORRECTED)
        assert again == corrected, f"corrected errors went on from {corrected} to {again}"
        assert await control.read(regs.UE_LOG_STATUS) & 0xF == 0

        # double-bit error in the next tree, made live by its commit
        fail = Action(verdict=VERDICT_QUEUE, queue=33, flow_mark=0xDEAD)
        await control.fail_action(fail)
        await control.write(regs.INJECT_POS, DOUBLE_POSITIONS[0] | DOUBLE_POSITIONS[1] << 16)
        await control.write(regs.INJECT, inject_word(SPLIT0, True))
        image = await control.load_tree(sets[1], 0, 1, bounds[1])
        bad_row = min(row for target, row in image.memory if target == TARGET_SPLIT0)
        self.reference.model.mark_uncorrectable(SPLIT0, bad_row, cycle_now())
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)
        await wait_cycles(self.dut, SETTLE)
        await traffic.stop()
        await self.drain()

        kinds = self.env.scoreboard.kinds
        assert kinds["uncorrectable"], "no result carried err_uncorrectable"
        assert await control.counter(regs.COUNT_UNCORRECTABLE) == kinds["uncorrectable"]
        assert await control.read(regs.INT_STATUS) & regs.INT_UNCORRECTABLE
        assert self.dut.irq.value == 1, "interrupt low with UNCORRECTABLE set and enabled"
        entry = await control.read(regs.UE_LOG)
        assert entry >> 31 and not entry >> 30 & 1, f"UE_LOG entry {entry:#x}"
        assert (entry >> 16 & 0x7F, entry & 0xFFFF) == (
            SPLIT0,
            bad_row,
        ), f"UE_LOG entry {entry:#x}, expected memory {SPLIT0:#x} row {bad_row}"
        coverage.require_bins("sk.result.kind", ["err_uncorrectable"], self.coverage_start)
