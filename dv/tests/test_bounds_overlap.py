import pyuvm
from skmodel import regs
from skmodel.fields import TARGET_ACTION, TARGET_CUT1, TARGET_LEAF, TARGET_SPLIT0

from env.axi_agents import OKAY, SLVERR
from env.base_test import SkBaseTest
from env.control import Control

EMPTY = (1, 0)


@pyuvm.test()
class BoundsOverlap(SkBaseTest):
    """Region bounds that overlap another region's range are refused with no change."""

    async def body(self):
        self.control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        trees = self.parameters["TREES"]
        regions = self.parameters["REGIONS"]

        # tree memories: ranges of one pipeline may not overlap
        await self.bounds(0, 0, TARGET_CUT1, (0, 255), OKAY)
        await self.bounds(0, 1, TARGET_CUT1, (128, 383), SLVERR)
        await self.bounds(0, 1, TARGET_CUT1, (256, 383), OKAY)
        await self.bounds(0, 1, TARGET_CUT1, (255, 255), SLVERR)
        await self.bounds(0, 2, TARGET_CUT1, EMPTY, OKAY)
        await self.bounds(0, 2, TARGET_CUT1, (384, 384), OKAY)
        if trees > 1:
            await self.bounds(1, 0, TARGET_CUT1, (0, 255), OKAY)
        await self.bounds(0, 0, TARGET_LEAF, (10, 20), OKAY)
        await self.bounds(0, 1, TARGET_LEAF, (20, 30), SLVERR)
        await self.bounds(0, 1, TARGET_LEAF, (0, 9), OKAY)
        await self.bounds(0, 0, TARGET_SPLIT0, (0, geometry.depth(TARGET_SPLIT0)), SLVERR)

        # the action memory is shared by every pipeline
        await self.bounds(0, 0, TARGET_ACTION, (0, 99), OKAY)
        if trees > 1:
            await self.bounds(1, 0, TARGET_ACTION, (50, 149), SLVERR)
            await self.bounds(1, 0, TARGET_ACTION, (100, 149), OKAY)
        await self.bounds(0, 1, TARGET_ACTION, (99, 120), SLVERR)

        # moving a range over its own rows is no overlap
        await self.bounds(0, 0, TARGET_CUT1, (1, 256), SLVERR)
        await self.bounds(0, 0, TARGET_CUT1, (0, 200), OKAY)

        # a selection out of range is refused
        await self.bounds(0, regions - 1, TARGET_CUT1, EMPTY, OKAY)
        if regions < 128:
            await self.select_refused(0, regions, TARGET_CUT1)
        if trees < 4:
            await self.select_refused(trees, 0, TARGET_CUT1)

    async def bounds(self, pipeline, region, memory, rows, expect):
        control = self.control
        await control.write(regs.REGION_SELECT, regs.REGION_SELECT_WORD(region, pipeline, memory))
        before = await control.read(regs.REGION_BOUNDS)
        word = regs.REGION_BOUNDS_WORD(*rows)
        await control.write(regs.REGION_BOUNDS, word, expect)
        after = await control.read(regs.REGION_BOUNDS)
        wanted = word if expect == OKAY else before
        assert after == wanted, (
            f"bounds of pipeline {pipeline} region {region} memory {memory} read {after:#x} "
            f"after writing {word:#x}, expected {wanted:#x}"
        )

    async def select_refused(self, pipeline, region, memory):
        control = self.control
        await control.write(regs.REGION_SELECT, regs.REGION_SELECT_WORD(region, pipeline, memory))
        await control.write(regs.REGION_BOUNDS, regs.REGION_BOUNDS_WORD(0, 0), SLVERR)
