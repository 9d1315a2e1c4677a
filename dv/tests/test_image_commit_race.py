import cocotb
import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import image_address
from skmodel.fields import TARGET_BEATS, row_bytes
from skmodel.refmodel import LATENCY

from env import coverage
from env.axi_agents import OKAY, SLVERR
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

RULE_SETS = ("acl-small-31", "acl-small-32")
OFFSETS = range(-6, 12)
# a held write is checked again in the cycle after its region turns FREE
RELEASE_SLACK = 2


@pyuvm.test()
class ImageCommitRace(SkBaseTest):
    """Image bursts that meet a commit naming their region, and writes held on a
    DRAINING region until it drains."""

    async def body(self):
        self.control = Control(self.env)
        await self.wait_init()
        rules = self.parameters["RULES"]
        self.bounds = [self.control.region_bounds(0, region, 2) for region in (0, 1)]
        sets = [rulegen.generate(name, id_space=rules) for name in RULE_SETS]
        self.images = []
        for region in (0, 1):
            await self.control.set_bounds(0, region, self.bounds[region])
            self.images.append(
                await self.control.load_tree(sets[region], 0, region, self.bounds[region])
            )
        await self.control.arm(0, 0, self.images[0].descriptor)
        await self.control.commit_ok(0, 0b1)
        self.active = 0

        pool = rulegen.hit_keys(sets[0], 400, self.seed) + rulegen.hit_keys(
            sets[1], 400, self.seed + 1
        )
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))

        for delay in OFFSETS:
            await self.race(delay)
        for _ in range(6):
            await self.held_until_drain()
        await traffic.stop()
        await self.drain()

        start = self.coverage_start
        coverage.require_bins("sk.image.commit_offset", [-1, 0, 1], start)
        coverage.require_bins("sk.image.held_release", ["held", "released_at_drain"], start)

    def rewrite(self, region):
        """One row of the region's own image, written again with the same data."""
        image = self.images[region]
        target, row, data = image.rows()[self.rng.randrange(len(image.rows()))]
        return image_address(target, 0, region, row), row_bytes(data, TARGET_BEATS[target])

    async def race(self, delay):
        """Commits the shadow region while an image burst to it starts delay cycles later."""
        shadow = self.active ^ 1
        await self.control.arm(0, 0, self.images[shadow].descriptor)
        await wait_cycles(self.dut, LATENCY + 8)
        address, data = self.rewrite(shadow)
        if delay < 0:
            image_task = cocotb.start_soon(self.env.image.write(address, data))
            await wait_cycles(self.dut, -delay)
            commit_task = cocotb.start_soon(self.control.commit(0, 0b1))
        else:
            commit_task = cocotb.start_soon(self.control.commit(0, 0b1))
            await wait_cycles(self.dut, delay)
            image_task = cocotb.start_soon(self.env.image.write(address, data))
        commit = await commit_task
        await image_task
        burst = self.env.image.bursts[-1]
        assert burst.address == address

        offset = burst.aw_cycle - commit.aw_cycle
        coverage.sample_image_commit_offset(offset)
        status = await self.control.read(regs.COMMIT_STATUS) & 0xF
        self.logger.info(
            f"delay {delay}: image address taken at {offset:+d} from the commit, commit "
            f"point {commit.b_cycle - commit.aw_cycle:+d}, commit code {status}, image {burst.resp}"
        )
        if offset == 0:
            assert (
                commit.resp == SLVERR and status == regs.COMMIT_ROWS_PENDING
            ), f"commit in the cycle of an image address handshake gave code {status}"
        if commit.resp == OKAY:
            assert status == regs.COMMIT_OK
            if burst.aw_cycle >= commit.b_cycle:
                assert burst.resp == SLVERR, (
                    f"image burst taken {burst.aw_cycle - commit.b_cycle} cycles after the "
                    f"commit point into the new ACTIVE region answered {burst.resp}"
                )
            self.active = shadow
        else:
            assert status == regs.COMMIT_ROWS_PENDING, f"commit refused with code {status}"

    async def held_until_drain(self):
        """Commits, then writes into the region just retired, which must wait for its drain."""
        shadow = self.active ^ 1
        await self.control.arm(0, 0, self.images[shadow].descriptor)
        await wait_cycles(self.dut, LATENCY + 8)
        retired = self.active
        address, data = self.rewrite(retired)
        commit = await self.control.commit_ok(0, 0b1)
        self.active = shadow
        resp = await self.env.image.write(address, data)
        burst = self.env.image.bursts[-1]
        offered = burst.aw_cycle - burst.aw_wait
        self.logger.info(
            f"write to the retired region offered at T{offered - commit.b_cycle:+d}, "
            f"taken at T{burst.aw_cycle - commit.b_cycle:+d}"
        )
        assert resp == OKAY, f"write after the drain answered {resp}"
        assert burst.aw_wait > 0, "write to a DRAINING region was taken at once"
        coverage.sample_image_held("held")
        assert (
            burst.aw_cycle <= commit.b_cycle + LATENCY + RELEASE_SLACK
        ), f"held write released {burst.aw_cycle - commit.b_cycle} cycles after the commit point"
        coverage.sample_image_held("released_at_drain")
