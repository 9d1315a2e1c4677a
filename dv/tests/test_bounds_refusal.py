import cocotb
import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import build_tree, image_address
from skmodel.fields import (
    TARGET_ACTION,
    TARGET_BEATS,
    TARGET_CUT0,
    TARGET_CUT1,
    TARGET_LEAF,
    TARGET_SPLIT0,
)
from update_helpers import (
    DRAIN_LAST,
    RELEASE_SLACK,
    Pool,
    check_every_latency,
    region_state,
    wait_until,
    write_image,
)

from env.axi_agents import OKAY, SLVERR
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

PROFILE = 0
SPLIT5 = TARGET_SPLIT0 + 5
EMPTY = (1, 0)
SLOTS = 8
LIVE_SLOT = 6
NEXT_SLOT = 7
RULE_SET = "acl-small-241"
TREE_RULES = 120
REGION_ACTIVE = 1

# (pipeline, region, memory, first, last, expected response), in order
OVERLAPS = (
    (0, 0, TARGET_CUT0, 0, 99, OKAY),
    (0, 1, TARGET_CUT0, 50, 149, SLVERR),
    (0, 1, TARGET_CUT0, 99, 99, SLVERR),
    (0, 1, TARGET_CUT0, 100, 149, OKAY),
    (0, 2, TARGET_CUT0, 0, 149, SLVERR),
    (0, 2, TARGET_CUT0, 20, 10, OKAY),
    (1, 0, TARGET_CUT0, 0, 99, OKAY),
    (0, 0, TARGET_CUT0, 0, 49, OKAY),
    (0, 2, TARGET_CUT0, 50, 99, OKAY),
    (0, 3, TARGET_LEAF, 10, 20, OKAY),
    (0, 4, TARGET_LEAF, 20, 30, SLVERR),
    (0, 4, TARGET_LEAF, 0, 9, OKAY),
    (0, 3, SPLIT5, 0, 15, OKAY),
    (0, 4, SPLIT5, 15, 31, SLVERR),
    (0, 4, SPLIT5, 100, None, SLVERR),
    (0, 5, TARGET_CUT1, 1000, None, SLVERR),
    (0, 5, TARGET_CUT1, 1000, 1010, OKAY),
    (0, 0, TARGET_ACTION, 0, 63, OKAY),
    (1, 0, TARGET_ACTION, 32, 95, SLVERR),
    (1, 0, TARGET_ACTION, 64, 127, OKAY),
    (1, 1, TARGET_ACTION, 127, 127, SLVERR),
    (0, 1, TARGET_ACTION, 60, 70, SLVERR),
    (0, 1, TARGET_ACTION, 128, 128, OKAY),
    (1, 1, TARGET_ACTION, 0, 0, SLVERR),
)


@pyuvm.test()
class BoundsRefusal(SkBaseTest):
    """Bounds that overlap another region in a tree memory of one pipeline or in the
    shared action memory, bounds past a memory's depth and bounds of a region that is
    ACTIVE, draining or has rows pending are refused and change nothing."""

    async def body(self):
        self.control = Control(self.env)
        await self.wait_init()
        control = self.control
        geometry = self.reference.geometry
        regions = self.parameters["REGIONS"]
        trees = self.parameters["TREES"]
        assert trees >= 2, "the shared action memory needs two pipelines here"

        # overlaps, depths and empty ranges
        for pipeline, region, memory, first, last, expect in OVERLAPS:
            if last is None:
                last = geometry.depth(memory)
            await self.bounds(pipeline, region, memory, first, last, expect)
        for pipeline, region, memory in (
            (0, regions, TARGET_CUT0),
            (trees, 0, TARGET_CUT0),
            (0, 0, 10),
        ):
            await self.out_of_range(pipeline, region, memory)

        # a refused range gives no rows to write
        await self.row_write(0, 1, TARGET_CUT0, 60, SLVERR)
        await self.row_write(0, 1, TARGET_CUT0, 120, OKAY)
        await self.row_write(1, 0, TARGET_ACTION, 40, SLVERR)
        await self.row_write(1, 0, TARGET_ACTION, 100, OKAY)

        # an ACTIVE region
        live = control.region_bounds(0, LIVE_SLOT, SLOTS)
        following = control.region_bounds(0, NEXT_SLOT, SLOTS)
        await control.set_bounds(0, LIVE_SLOT, live)
        await control.set_bounds(0, NEXT_SLOT, following)
        pairs = rulegen.generate(RULE_SET, id_space=self.parameters["RULES"])[:TREE_RULES]
        image = await control.load_tree(pairs, 0, LIVE_SLOT, live)
        keys = rulegen.hit_keys(image.rules, 300, self.seed, PROFILE)
        traffic = self.start_traffic(Pool(self.rng, keys).draw)
        await control.arm(PROFILE, 0, image.descriptor)
        await control.commit_ok(PROFILE, 0b1)
        state, _ = await region_state(control, 0, LIVE_SLOT)
        assert state == REGION_ACTIVE, f"committed region reads state {state}"
        for memory in (TARGET_CUT0, TARGET_LEAF, TARGET_ACTION):
            first, last = live.range(memory)
            await self.bounds(0, LIVE_SLOT, memory, first, last, SLVERR)
            await self.bounds(0, LIVE_SLOT, memory, first, first, SLVERR)

        # rows pending in a FREE region
        await self.pending_rows(pairs, following)

        # the retired region is refused while keys still read it, then accepted
        next_image = self.next_image
        await control.arm(PROFILE, 0, next_image.descriptor)
        first, last = live.range(TARGET_LEAF)
        writes = [
            (regs.COMMIT, regs.COMMIT_WORD(PROFILE, 0b1, 0)),
            (regs.REGION_SELECT, regs.REGION_SELECT_WORD(LIVE_SLOT, 0, TARGET_LEAF)),
            (regs.REGION_BOUNDS, regs.REGION_BOUNDS_WORD(first, first)),
        ]
        records = await control.burst_writes(writes)
        commit, bounds = records[0], records[2]
        assert commit.resp == OKAY, f"commit answered {commit.resp}"
        point = commit.b_cycle
        in_flight = [
            accept for accept in self.env.scoreboard.accepted if point - 8 <= accept.cycle < point
        ]
        assert in_flight, "no key was in flight across the commit point"
        assert bounds.resp == SLVERR, (
            f"bounds of the region retired at T answered OKAY at T{bounds.b_cycle - point:+d} "
            f"while keys accepted before T still read it"
        )
        await wait_cycles(self.dut, DRAIN_LAST + RELEASE_SLACK)
        await self.bounds(0, LIVE_SLOT, TARGET_LEAF, first, first, OKAY)
        await self.bounds(0, LIVE_SLOT, TARGET_LEAF, first, last, OKAY)
        first, last = following.range(TARGET_LEAF)
        await self.bounds(0, NEXT_SLOT, TARGET_LEAF, first, last, SLVERR)

        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)

    async def bounds(self, pipeline, region, memory, first, last, expect):
        control = self.control
        await control.write(regs.REGION_SELECT, regs.REGION_SELECT_WORD(region, pipeline, memory))
        before = await control.read(regs.REGION_BOUNDS)
        word = regs.REGION_BOUNDS_WORD(first, last)
        record = await control.write(regs.REGION_BOUNDS, word, None)
        assert record.resp == expect, (
            f"bounds {first} to {last} of pipeline {pipeline} region {region} memory {memory} "
            f"answered {record.resp}, expected {expect}"
        )
        after = await control.read(regs.REGION_BOUNDS)
        wanted = word if expect == OKAY else before
        assert after == wanted, (
            f"bounds of pipeline {pipeline} region {region} memory {memory} read {after:#010x} "
            f"after writing {word:#010x}, expected {wanted:#010x}"
        )
        return record

    async def out_of_range(self, pipeline, region, memory):
        """Reads of an out-of-range selection have no defined response, so only the write is checked."""
        control = self.control
        await control.write(regs.REGION_SELECT, regs.REGION_SELECT_WORD(region, pipeline, memory))
        await control.write(regs.REGION_BOUNDS, regs.REGION_BOUNDS_WORD(0, 0), SLVERR)

    async def row_write(self, pipeline, region, memory, row, expect):
        data = bytes(16 * TARGET_BEATS[memory])
        resp = await self.env.image.write(image_address(memory, pipeline, region, row), data)
        assert resp == expect, (
            f"image row {row} of pipeline {pipeline} region {region} memory {memory} answered "
            f"{resp}, expected {expect}"
        )

    async def pending_rows(self, pairs, following):
        """A bounds write while a long burst to the region has rows not yet written."""
        geometry = self.reference.geometry
        image = build_tree(
            pairs, geometry.leaf_size, geometry, following, region=NEXT_SLOT, pipeline=0
        )
        writes = image.writes()
        longest = max(range(len(writes)), key=lambda index: len(writes[index][1]))
        count = len(self.env.image.bursts)
        writer = cocotb.start_soon(self.env.image.write(*writes[longest]))
        await wait_until(
            self.dut, lambda: len(self.env.image.bursts) > count, 200, "long burst never taken"
        )
        first, last = following.range(TARGET_CUT0)
        record = await self.bounds(0, NEXT_SLOT, TARGET_CUT0, first, last, SLVERR)
        resp = await writer
        assert resp == OKAY, f"long burst answered {resp}"
        burst = self.env.image.bursts[count]
        assert burst.aw_cycle < record.aw_cycle and record.b_cycle < burst.w_cycles[-1], (
            f"bounds write (cycles {record.aw_cycle} to {record.b_cycle}) did not fall inside the "
            f"burst (address {burst.aw_cycle}, last beat {burst.w_cycles[-1]})"
        )
        await write_image(self.env, image)
        self.next_image = image
