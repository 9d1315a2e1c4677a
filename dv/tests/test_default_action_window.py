import bisect

import pyuvm
from skmodel import rulegen
from skmodel.fields import RESET_ACTION, VERDICT_DROP, VERDICT_PERMIT, VERDICT_QUEUE
from update_helpers import Pool, ResultLog, check_commit_ack, check_every_latency, marked_action

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

PROFILE = 3
OTHER_PROFILE = 1
RULE_SET = "ipc-small-161"
COMMITS = 24
OFFSETS = (-2, -1, 0, 1)
VERDICTS = (VERDICT_DROP, VERDICT_PERMIT, VERDICT_QUEUE)


@pyuvm.test()
class DefaultActionWindow(SkBaseTest):
    """Staged default actions become current only at a commit point of their own
    profile; misses accepted two cycles before to one cycle after it get the old
    or the new default exactly."""

    async def body(self):
        control = Control(self.env)
        log = ResultLog(self.env.scoreboard)
        await self.wait_init()
        bounds = control.region_bounds(0, 0, 2)
        await control.set_bounds(0, 0, bounds)
        pairs = rulegen.generate(RULE_SET, id_space=self.parameters["RULES"], catch_all=False)
        image = await control.load_tree(pairs, 0, 0, bounds)

        misses = rulegen.miss_keys(image.rules, 300, f"{self.seed}/miss", PROFILE)
        assert len(misses) > 100, "too few keys miss the rule set"
        keys = misses * 3 + rulegen.hit_keys(image.rules, 200, f"{self.seed}/hit", PROFILE)
        keys += rulegen.random_keys(100, f"{self.seed}/other", OTHER_PROFILE)
        traffic = self.start_traffic(Pool(self.rng, keys).draw, chunk=8)

        # expected defaults of the profile as (commit point, action)
        current = [(0, RESET_ACTION)]
        points = []
        for index in range(COMMITS):
            staged = marked_action(VERDICTS[index % 3], 0x1000 + index, queue=index % 64)
            await control.default_action(PROFILE, staged)
            await control.default_action(
                OTHER_PROFILE, marked_action(VERDICT_QUEUE, 0x2000 + index)
            )
            await wait_cycles(self.dut, self.rng.randrange(20, 60))

            # a commit of another profile leaves this default alone
            if index % 4 == 1:
                await control.commit_ok(OTHER_PROFILE, 0, spill=True)
                await wait_cycles(self.dut, self.rng.randrange(10, 30))

            if index % 3 == 0:
                await control.arm(PROFILE, 0, image.descriptor)
            await wait_cycles(self.dut, self.rng.randrange(8))
            record = await control.commit_ok(
                PROFILE, 0b1 if index % 3 == 0 else 0, spill=index % 3 != 0
            )
            check_commit_ack(record)
            current.append((record.b_cycle, staged))
            points.append(record.b_cycle)
            await wait_cycles(self.dut, self.rng.randrange(30, 70))

        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)

        # every miss of the profile gets the default of the last commit point at or before it
        starts = [cycle for cycle, _ in current]
        checked = 0
        for cycle, _, expected, actual in log.between(profile=PROFILE):
            if expected["hit"]:
                continue
            wanted = current[bisect.bisect_right(starts, cycle) - 1][1]
            got = (actual["hit"], actual["verdict"], actual["queue"], actual["flow_mark"])
            assert got == (0, wanted.verdict, wanted.queue, wanted.flow_mark), (
                f"miss accepted in cycle {cycle}: (hit, verdict, queue, flow_mark) {got}, "
                f"expected the default {wanted}"
            )
            checked += 1
        assert checked, "no miss was checked"

        seen = {offset: 0 for offset in OFFSETS}
        for point in points:
            for offset in OFFSETS:
                near = [
                    entry
                    for entry in log.between(point + offset, point + offset + 1, PROFILE)
                    if not entry[2]["hit"]
                ]
                if near:
                    seen[offset] += 1
                    coverage.sample_commit_key_offset(offset)
        self.logger.info(f"misses next to a commit point by offset: {seen}")
        coverage.require_bins("sk.commit.key_offset", list(OFFSETS), self.coverage_start)
