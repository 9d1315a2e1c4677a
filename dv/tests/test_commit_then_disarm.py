import pyuvm
from skmodel import regs, rulegen
from skmodel.fields import VERDICT_DROP, VERDICT_PERMIT, VERDICT_QUEUE, SpillEntry
from skmodel.refmodel import LATENCY

from env.axi_agents import OKAY
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control
from update_helpers import (
    Pool,
    ResultLog,
    check_after_commit,
    check_commit_ack,
    check_every_latency,
    marked_action,
    region_state,
    spare_ids,
    spill_state,
)

PROFILE = 2
OTHER_PROFILE = 0
RULE_SETS = ("fw-small-121", "fw-small-122")
ROUNDS = 6
ENTRIES = (3, 11)
HOLD = 3 * LATENCY
REGION_ACTIVE = 1


@pyuvm.test()
class CommitThenDisarm(SkBaseTest):
    """A commit with the spill flag followed at once by a disarm of the entry it made
    active, a descriptor write for its masked tree and a default-action write."""

    async def body(self):
        control = Control(self.env)
        log = ResultLog(self.env.scoreboard)
        await self.wait_init()
        rules = self.parameters["RULES"]
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        # tree priorities start above the patches, so a patch always wins its keys
        sets = [
            rulegen.generate(name, id_space=rules, first_priority=10, catch_all=False)
            for name in RULE_SETS
        ]
        images = []
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
            images.append(await control.load_tree(sets[region], 0, region, bounds[region]))
        tree_rules = images[0].rules + images[1].rules

        # one patch per round, each a copy of a tree rule moved to the top under a spare ID
        ids = spare_ids(tree_rules, rules, ROUNDS, self.seed)
        patches = []
        for index in range(ROUNDS):
            rule, _ = images[index % 2].rules[self.rng.randrange(len(images[index % 2].rules))]
            action = marked_action(VERDICT_QUEUE, 0x5000 + index, queue=index + 1)
            patches.append(SpillEntry(rule.replace(priority=0, rule_id=ids[index]), action))
        defaults = [
            marked_action(VERDICT_PERMIT if index % 2 else VERDICT_DROP, 0x6000 + index)
            for index in range(ROUNDS + 2)
        ]

        # first version
        await control.default_action(PROFILE, defaults[0])
        await control.arm(PROFILE, 0, images[0].descriptor)
        await control.commit_ok(PROFILE, 0b1)
        await control.arm(PROFILE, 0, images[1].descriptor)
        await control.default_action(PROFILE, defaults[1])

        keys = []
        for index, pairs in enumerate(sets):
            keys += rulegen.hit_keys(pairs, 300, f"{self.seed}/tree{index}", PROFILE)
        keys += rulegen.hit_keys(
            [patch.rule for patch in patches], 600, f"{self.seed}/patch", PROFILE
        )
        keys += rulegen.miss_keys(sets[0] + sets[1], 200, f"{self.seed}/miss", PROFILE)
        keys += rulegen.random_keys(60, f"{self.seed}/other", OTHER_PROFILE)
        pool = Pool(self.rng, keys)
        traffic = self.start_traffic(pool.draw, chunk=16)
        await wait_cycles(self.dut, 100)

        active = 0
        points = []
        for index in range(ROUNDS):
            entry = ENTRIES[index % 2]
            records = await control.burst_writes(
                control.spill_writes(entry, PROFILE, patches[index])
            )
            assert all(
                record.resp == OKAY for record in records
            ), f"round {index}: load of spill entry {entry} answered {[r.resp for r in records]}"

            # commit, then at once disarm the entry it activates and re-arm the retired tree
            low, high = images[active].descriptor.data_words()
            writes = [
                (regs.COMMIT, regs.COMMIT_WORD(PROFILE, 0b1, 1)),
                (regs.SPILL_DISARM, entry),
                (regs.DESC_DATA0, low),
                (regs.DESC_DATA1, high),
                (regs.DESC_WRITE, regs.DESC_WRITE_WORD(PROFILE, 0)),
                (regs.DEFAULT_ACTION(PROFILE), defaults[index + 2].to_int()),
            ]
            records = await control.burst_writes(writes)
            assert all(
                record.resp == OKAY for record in records
            ), f"round {index}: commit and the writes behind it answered {[r.resp for r in records]}"
            commit = records[0]
            check_commit_ack(commit)
            check_after_commit(commit, records[1:])
            points.append((commit.b_cycle, records[1].b_cycle, entry, index))
            active ^= 1

            await wait_cycles(self.dut, HOLD)
            shadow, live, draining, owner = await spill_state(control, entry)
            assert (shadow, live, draining, owner) == (0, 1, 0, PROFILE), (
                f"round {index}: spill entry {entry} reads shadow {shadow} active {live} "
                f"draining {draining} owner {owner} after its disarm"
            )
            state, _ = await region_state(control, 0, active)
            assert (
                state == REGION_ACTIVE
            ), f"round {index}: committed region {active} in state {state}"

        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)

        # each commit installed exactly what was armed and staged before it
        ends = [point for point, *_ in points[1:]] + [log.entries[-1][0] + 1]
        for (point, disarm_cycle, entry, index), end in zip(points, ends):
            patch = patches[index]
            hits = [
                actual
                for cycle, key, _, actual in log.between(point, end, PROFILE)
                if patch.rule.matches(key)
            ]
            assert hits, f"round {index}: no key hit the patch of entry {entry}"
            for actual in hits:
                assert actual["spill_hit"] == 1 and actual["rule_id"] == patch.rule.rule_id, (
                    f"round {index}: key matching the patch of entry {entry} got rule "
                    f"{actual['rule_id']} spill_hit {actual['spill_hit']}"
                )
            after_disarm = [
                cycle
                for cycle, key, _, actual in log.between(disarm_cycle, end, PROFILE)
                if patch.rule.matches(key)
            ]
            assert after_disarm, f"round {index}: no patch key accepted after the disarm"
            misses = [
                actual
                for _, _, expected, actual in log.between(point, end, PROFILE)
                if not expected["hit"]
            ]
            assert misses, f"round {index}: no key of profile {PROFILE} missed"
            wanted = defaults[index + 1]
            for actual in misses:
                assert (actual["verdict"], actual["flow_mark"]) == (
                    wanted.verdict,
                    wanted.flow_mark,
                ), (
                    f"round {index}: miss got verdict {actual['verdict']} mark "
                    f"{actual['flow_mark']:#x}, expected the committed default {wanted}"
                )
