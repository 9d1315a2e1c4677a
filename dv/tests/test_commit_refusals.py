from dataclasses import replace

import cocotb
import pyuvm
from skmodel import regs, rulegen
from skmodel.fields import VERDICT_PERMIT
from skmodel.refmodel import LATENCY
from update_helpers import (
    Pool,
    check_commit_ack,
    check_every_latency,
    marked_action,
    wait_until,
)

from env.axi_agents import OKAY, SLVERR
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

SLOTS = 4
CODE_MASK = 0xF
COUNT_SHIFT = 16
# o_irq follows INT_STATUS within this many cycles of the B that sets it
IRQ_DELAY = 2
OUT_OF_RANGE_REGION = 100


@pyuvm.test()
class CommitRefusals(SkBaseTest):
    """Every commit status code, each refusal with SLVERR, the refused-commit count,
    INT_STATUS.COMMIT_REFUSED and o_irq when enabled, and no change in results."""

    async def body(self):
        self.control = Control(self.env)
        await self.wait_init()
        control = self.control
        profiles = self.parameters["PROFILES"]
        trees = self.parameters["TREES"]
        regions = self.parameters["REGIONS"]
        assert trees == 2, "the cases below are laid out for two tree pipelines"
        rules = self.parameters["RULES"]
        self.enabled = 0

        # profile 0 uses regions 0 and 1 of both pipelines, profile 1 region 2 of pipeline 0
        bounds = {}
        for pipeline in range(trees):
            for region in range(3):
                bounds[(pipeline, region)] = control.region_bounds(pipeline, region, SLOTS)
                await control.set_bounds(pipeline, region, bounds[(pipeline, region)])
        names = {
            (0, 0): "fw-small-261",
            (0, 1): "fw-small-262",
            (1, 0): "acl-small-263",
            (1, 1): "acl-small-264",
            (0, 2): "ipc-small-265",
        }
        images = {}
        pool = []
        for (pipeline, region), name in names.items():
            # each pipeline's rule IDs in its own half, so trees of one profile never tie
            pairs = rulegen.generate(name, id_space=rules // 2, catch_all=False)
            pairs = [
                (rule.replace(rule_id=rule.rule_id + pipeline * rules // 2), action)
                for rule, action in pairs
            ]
            images[(pipeline, region)] = await control.load_tree(
                pairs, pipeline, region, bounds[(pipeline, region)]
            )
            profile = 1 if region == 2 else 0
            pool += rulegen.hit_keys(pairs, 150, f"{self.seed}/{pipeline}/{region}", profile)
            pool += rulegen.miss_keys(pairs, 40, f"{self.seed}/{pipeline}/{region}/miss", profile)

        await control.arm(0, 0, images[(0, 0)].descriptor)
        await control.arm(0, 1, images[(1, 0)].descriptor)
        await self.commit_ok(0, 0b11)
        await control.arm(1, 0, images[(0, 2)].descriptor)
        await self.commit_ok(1, 0b01)
        # staged only: a refused commit must not make it current
        await control.default_action(0, marked_action(VERDICT_PERMIT, 0xD00D))
        traffic = self.start_traffic(Pool(self.rng, pool).draw)
        await wait_cycles(self.dut, 100)

        # profile and mask
        await self.refused(profiles, 0b01, False, regs.COMMIT_BAD_PROFILE)
        await self.refused(63, 0, False, regs.COMMIT_BAD_PROFILE)
        await self.refused(0, 1 << trees, False, regs.COMMIT_BAD_MASK)
        await self.refused(0, 0, False, regs.COMMIT_BAD_MASK)
        await self.refused(0, 0b1000, True, regs.COMMIT_BAD_MASK)

        # armed state, which a refusal leaves as it was
        await self.refused(0, 0b10, False, regs.COMMIT_NOT_ARMED)
        await control.arm(0, 0, images[(0, 1)].descriptor)
        await self.refused(0, 0b11, False, regs.COMMIT_NOT_ARMED)
        await self.commit_ok(0, 0b01)

        # region out of range or held by another profile
        far = replace(images[(1, 1)].descriptor, region=OUT_OF_RANGE_REGION)
        assert far.region >= regions
        await control.arm(0, 1, far)
        await self.refused(0, 0b10, False, regs.COMMIT_REGION_BUSY)
        await control.arm(0, 0, images[(0, 2)].descriptor)
        await self.refused(0, 0b01, False, regs.COMMIT_REGION_BUSY)

        # rows pending, then a busy region ahead of them
        await wait_cycles(self.dut, LATENCY + 4)
        await control.arm(0, 0, images[(0, 0)].descriptor)
        writes = images[(0, 0)].writes()
        longest = max(writes, key=lambda write: len(write[1]))
        count = len(self.env.image.bursts)
        writer = cocotb.start_soon(self.env.image.write(*longest))
        await wait_until(
            self.dut, lambda: len(self.env.image.bursts) > count, 200, "rewrite burst never taken"
        )
        pending = await self.refused(0, 0b01, False, regs.COMMIT_ROWS_PENDING)
        busy = await self.refused(0, 0b11, False, regs.COMMIT_REGION_BUSY)
        assert await writer == OKAY, "rewrite burst refused"
        burst = self.env.image.bursts[count]
        for record in (pending, busy):
            assert burst.aw_cycle < record.aw_cycle and record.b_cycle < burst.w_cycles[-1], (
                f"commit (cycles {record.aw_cycle} to {record.b_cycle}) did not fall inside the "
                f"rewrite burst (address {burst.aw_cycle}, last beat {burst.w_cycles[-1]})"
            )
        await self.commit_ok(0, 0b01)

        # the same with the interrupt enabled
        self.enabled = regs.INT_COMMIT_REFUSED
        await control.write(regs.INT_ENABLE, self.enabled)
        await self.refused(0, 0, False, regs.COMMIT_BAD_MASK)
        await self.refused(profiles, 0b01, True, regs.COMMIT_BAD_PROFILE)
        await control.arm(0, 1, images[(1, 1)].descriptor)
        await self.commit_ok(0, 0b10)
        await wait_cycles(self.dut, IRQ_DELAY)
        assert int(self.dut.irq.value) == 0, "o_irq raised by a commit that took effect"

        await wait_cycles(self.dut, 2 * LATENCY)
        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)

    async def counts(self):
        status = await self.control.read(regs.COMMIT_STATUS)
        counter = await self.control.counter(regs.COUNT_COMMIT_REFUSALS)
        return status, counter

    async def commit_ok(self, profile, mask, spill=False):
        status, counter = await self.counts()
        record = await self.control.commit_ok(profile, mask, spill)
        check_commit_ack(record)
        after, counter_after = await self.counts()
        assert (
            after & CODE_MASK == regs.COMMIT_OK
        ), f"COMMIT_STATUS {after:#x} after a commit that took effect"
        assert (after >> COUNT_SHIFT, counter_after) == (
            status >> COUNT_SHIFT,
            counter,
        ), "refusal counts moved on a commit that took effect"
        return record

    async def refused(self, profile, mask, spill, code):
        control = self.control
        status, counter = await self.counts()
        record = await control.commit(profile, mask, spill)
        check_commit_ack(record)
        assert record.resp == SLVERR, (
            f"commit of profile {profile} mask {mask:#x} spill {int(spill)} answered {record.resp}, "
            f"expected SLVERR with code {code}"
        )
        await wait_cycles(self.dut, IRQ_DELAY)
        irq = int(self.dut.irq.value)
        after, counter_after = await self.counts()
        assert after & CODE_MASK == code, (
            f"commit of profile {profile} mask {mask:#x} spill {int(spill)} refused with code "
            f"{after & CODE_MASK}, expected {code}"
        )
        assert (
            after >> COUNT_SHIFT == (status >> COUNT_SHIFT) + 1
        ), f"COMMIT_STATUS count {after >> COUNT_SHIFT} after {status >> COUNT_SHIFT}"
        assert (
            counter_after == counter + 1
        ), f"refused-commit counter {counter_after} after {counter}"
        pending = await control.read(regs.INT_STATUS)
        assert pending & regs.INT_COMMIT_REFUSED, f"INT_STATUS {pending:#x} after a refused commit"
        assert irq == int(bool(self.enabled)), f"o_irq {irq} with INT_ENABLE {self.enabled:#x}"
        await control.write(regs.INT_STATUS, regs.INT_COMMIT_REFUSED)
        assert (
            not await control.read(regs.INT_STATUS) & regs.INT_COMMIT_REFUSED
        ), "COMMIT_REFUSED not cleared"
        await wait_cycles(self.dut, IRQ_DELAY)
        assert int(self.dut.irq.value) == 0, "o_irq still high after INT_STATUS was cleared"
        return record
