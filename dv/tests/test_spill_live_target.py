import cocotb
import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import build_tree
from skmodel.fields import VERDICT_QUEUE, SpillEntry
from skmodel.refmodel import LATENCY
from update_helpers import (
    Pool,
    ResultLog,
    check_commit_ack,
    check_every_latency,
    marked_action,
    spare_ids,
)

from env.axi_agents import OKAY
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

PROFILE = 0
RULE_SET = "fw-small-201"
REWRITE_SET = "mix-medium-202"
TRIALS = 10
LIVE_LIMIT = 64
# keys of the new patch accepted this soon after the commit point must hit it
FIRST_KEYS = 16


@pyuvm.test()
class SpillLiveTarget(SkBaseTest):
    """Cycles from the first staging write of a spill entry to the commit point that
    makes it live, with back-to-back control writes while a tree image streams into
    the shadow region."""

    async def body(self):
        control = Control(self.env)
        log = ResultLog(self.env.scoreboard)
        await self.wait_init()
        rules = self.parameters["RULES"]
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
        pairs = rulegen.generate(RULE_SET, id_space=rules, first_priority=10)
        image = await control.load_tree(pairs, 0, 0, bounds[0])
        await control.arm(PROFILE, 0, image.descriptor)
        await control.commit_ok(PROFILE, 0b1)

        # tree rules moved to the top under spare rule IDs
        ids = spare_ids(image.rules, rules, TRIALS, self.seed)
        patches = []
        for index in range(TRIALS):
            rule, _ = image.rules[self.rng.randrange(len(image.rules) - 2)]
            action = marked_action(VERDICT_QUEUE, 0x3000 + index, queue=index)
            patches.append(SpillEntry(rule.replace(priority=index, rule_id=ids[index]), action))
        tree_keys = rulegen.hit_keys(image.rules, 300, f"{self.seed}/tree", PROFILE)
        pool = Pool(self.rng, tree_keys)
        traffic = self.start_traffic(pool.draw, chunk=4)

        # the shadow region takes one rewrite after another meanwhile
        rewrite = rulegen.generate(REWRITE_SET, id_space=rules)
        streaming = Streaming(control, rewrite, bounds[1])
        streaming.task = cocotb.start_soon(streaming.run())
        await wait_cycles(self.dut, 40)

        measured = []
        for index, patch in enumerate(patches):
            pool.keys = tree_keys[:60] + rulegen.hit_keys(
                [patch.rule], 240, f"{self.seed}/patch{index}", PROFILE
            )
            await wait_cycles(self.dut, 30)
            writes = control.spill_writes(index, PROFILE, patch)
            writes.append((regs.COMMIT, regs.COMMIT_WORD(PROFILE, 0, 1)))
            records = await control.burst_writes(writes)
            assert all(
                record.resp == OKAY for record in records
            ), f"trial {index}: staging, load and commit answered {[r.resp for r in records]}"
            commit = records[-1]
            check_commit_ack(commit)
            start = min(records[0].aw_cycle, records[0].w_cycle)
            live = commit.b_cycle - start
            measured.append((index, start, commit.b_cycle, live))
            self.logger.info(
                f"trial {index}: spill entry live {live} cycles after its first staging write"
            )
            busy = [
                burst
                for burst in self.env.image.bursts
                if any(start <= cycle <= commit.b_cycle for cycle in burst.w_cycles)
            ]
            assert busy, f"trial {index}: the image port carried no beat while the patch was loaded"
            await wait_cycles(self.dut, 2 * LATENCY)

        streaming.running = False
        await streaming.task
        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)

        worst = max(live for *_, live in measured)
        print(f"spill_live_cycles={worst}", flush=True)
        for index, start, point, live in measured:
            patch = patches[index].rule
            assert (
                live <= LIVE_LIMIT
            ), f"trial {index}: spill rule live {live} cycles after its first write"
            before = [
                actual
                for _, key, _, actual in log.between(start, point, PROFILE)
                if patch.matches(key)
            ]
            after = [
                actual
                for _, key, _, actual in log.between(point, point + FIRST_KEYS, PROFILE)
                if patch.matches(key)
            ]
            assert (
                after
            ), f"trial {index}: no key of the patch accepted within {FIRST_KEYS} cycles of T"
            for actual in after:
                assert (
                    actual["spill_hit"] and actual["rule_id"] == patch.rule_id
                ), f"trial {index}: key accepted just after the commit point missed the patch"
            for actual in before:
                assert (
                    actual["rule_id"] != patch.rule_id
                ), f"trial {index}: key accepted before the commit point hit the patch"


class Streaming:
    """Writes one tree image into a FREE region again and again, two bursts at a time."""

    def __init__(self, control, pairs, bounds):
        self.control = control
        self.pairs = pairs
        self.bounds = bounds
        self.running = True
        self.task = None

    async def run(self):
        env = self.control.env
        geometry = env.scoreboard.reference.geometry
        image = build_tree(
            self.pairs, geometry.leaf_size, geometry, self.bounds, region=1, pipeline=0
        )
        # two bursts in flight, so W beats go on while a burst waits for its B
        in_flight = []
        while self.running:
            for address, data in image.writes():
                if not self.running:
                    break
                in_flight.append((address, cocotb.start_soon(env.image.write(address, data))))
                if len(in_flight) == 2:
                    await self.finish(in_flight.pop(0))
        while in_flight:
            await self.finish(in_flight.pop(0))

    @staticmethod
    async def finish(write):
        address, task = write
        resp = await task
        assert resp == OKAY, f"shadow rewrite burst at {address:#012x} answered {resp}"
