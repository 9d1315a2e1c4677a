import cocotb
import pyuvm
from skmodel import rulegen
from skmodel.builder import build_tree
from skmodel.refmodel import LATENCY
from update_helpers import (
    DRAIN_FIRST,
    DRAIN_LAST,
    RELEASE_SLACK,
    Pool,
    check_commit_ack,
    check_every_latency,
    first_offer,
    write_bursts,
)

from env import coverage
from env.axi_agents import OKAY, SLVERR
from env.base_test import SkBaseTest, switching_keys
from env.clocking import wait_cycles
from env.control import Control

PROFILE = 0
RULE_SET_COUNT = 10
# wanted cycle of the first image address offer, counted from the commit point
TARGETS = (1, 1, 0, 1, 2, 1, 1, 1)
REQUIRED_AT_TARGET = 4
# keys fill the pipeline before each commit
SETTLE = 100


@pyuvm.test()
class RetiredRegionWrite(SkBaseTest):
    """An image write to the region that a commit has just retired, offered in the cycle
    after the commit point, is held until the region drains, is then written, and the
    image it completes goes live with the next commit."""

    async def body(self):
        self.control = Control(self.env)
        await self.wait_init()
        control = self.control
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
        sets = [
            rulegen.generate(f"acl-small-{181 + index}", id_space=rules)
            for index in range(RULE_SET_COUNT)
        ]
        first = await control.load_tree(sets[0], 0, 0, bounds[0])
        await control.arm(PROFILE, 0, first.descriptor)
        await control.commit_ok(PROFILE, 0b1)
        shadow = await control.load_tree(sets[1], 0, 1, bounds[1])
        await control.arm(PROFILE, 0, shadow.descriptor)
        active = 0

        keys = []
        for index, pairs in enumerate(sets[: len(TARGETS) + 2]):
            keys += rulegen.hit_keys(pairs, 150, f"{self.seed}/{index}", PROFILE)
        pool = Pool(self.rng, keys)
        traffic = self.start_traffic(pool.draw)
        await wait_cycles(self.dut, SETTLE)

        # the first round measures how far the offer lands from the commit point
        delay = 0
        offsets = []
        points = []
        for index, target in enumerate(TARGETS):
            retired = active
            image = build_tree(
                sets[index + 2],
                geometry.leaf_size,
                geometry,
                bounds[retired],
                region=retired,
                pipeline=0,
            )
            writes = image.writes()
            count = len(self.env.image.bursts)
            commit, responses = await self.commit_and_write(writes[:1], delay)
            check_commit_ack(commit)
            assert commit.resp == OKAY, f"round {index}: commit answered {commit.resp}"
            points.append(commit.b_cycle)
            active ^= 1

            burst = self.env.image.bursts[count]
            offset = first_offer(burst) - commit.b_cycle
            taken = burst.aw_cycle - commit.b_cycle
            offsets.append(offset)
            self.logger.info(
                f"round {index}: first burst offered at T{offset:+d}, taken at T{taken:+d}, "
                f"answered {responses[0]}"
            )
            if taken < 0:
                # taken while the region was still ACTIVE
                assert (
                    responses[0] == SLVERR
                ), f"round {index}: burst into an ACTIVE region answered {responses[0]}"
                await wait_cycles(self.dut, LATENCY + RELEASE_SLACK)
                responses[0:1] = await write_bursts(self.env, writes[:1])
            else:
                assert (
                    responses[0] != SLVERR
                ), f"round {index}: burst offered at T{offset:+d} into the retired region was refused"
                if offset < DRAIN_FIRST:
                    assert taken >= DRAIN_FIRST, (
                        f"round {index}: burst offered at T{offset:+d} taken at T{taken:+d}, "
                        f"before the retired region can be FREE"
                    )
                    coverage.sample_image_held("held")
                assert (
                    taken <= DRAIN_LAST + RELEASE_SLACK
                ), f"round {index}: held burst taken at T{taken:+d}, after the drain window"
                coverage.sample_image_held("released_at_drain")

            # the rest of the image lands while no key runs
            await traffic.stop()
            responses += await write_bursts(self.env, writes[1:])
            bad = [(number, resp) for number, resp in enumerate(responses) if resp != OKAY]
            assert not bad, f"round {index}: image bursts answered {bad[:4]}"
            self.reference.image_written(image)
            await control.arm(PROFILE, 0, image.descriptor)

            following = TARGETS[index + 1] if index + 1 < len(TARGETS) else target
            delay += following - offset
            traffic = self.start_traffic(pool.draw)
            await wait_cycles(self.dut, SETTLE)

        # the last image written goes live as well
        last = await control.commit_ok(PROFILE, 0b1)
        points.append(last.b_cycle)
        await wait_cycles(self.dut, 3 * LATENCY)
        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)

        at_target = sum(1 for offset in offsets if offset == 1)
        assert at_target >= REQUIRED_AT_TARGET, (
            f"only {at_target} first bursts were offered in the cycle after the commit point "
            f"(offsets {offsets})"
        )
        for point in points:
            assert switching_keys(
                self.reference, self.env.scoreboard.accepted, point, LATENCY
            ), f"no key near the commit point {point} saw the new image"
        coverage.require_bins(
            "sk.image.held_release", ["held", "released_at_drain"], self.coverage_start
        )

    async def commit_and_write(self, writes, delay):
        """Starts the commit and the image bursts ``delay`` cycles apart (the bursts first
        when negative) and returns the commit record and the burst responses."""
        if delay >= 0:
            commit_task = cocotb.start_soon(self.control.commit(PROFILE, 0b1))
            await wait_cycles(self.dut, delay)
            writer = cocotb.start_soon(write_bursts(self.env, writes))
        else:
            writer = cocotb.start_soon(write_bursts(self.env, writes))
            await wait_cycles(self.dut, -delay)
            commit_task = cocotb.start_soon(self.control.commit(PROFILE, 0b1))
        commit = await commit_task
        responses = await writer
        return commit, responses
