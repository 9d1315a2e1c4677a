import dataclasses

import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import build_tree, image_address
from skmodel.fields import ACTION_WORDS_PER_ROW, TARGET_ACTION, TARGET_BEATS, TARGET_LEAF, row_bytes
from update_helpers import (
    Pool,
    ResultLog,
    StrobeFault,
    check_commit_ack,
    check_every_latency,
    marked_action,
    region_state,
    write_bursts,
)

from env.axi_agents import OKAY, SLVERR
from env.base_test import SkBaseTest
from env.clocking import cycle_now, wait_cycles
from env.control import Control

PROFILE = 0
LIVE_SET = "acl-small-621"
NEW_SET = "acl-small-622"
BURST_ROWS = 8
LEAF_ROWS = 5
AFTER_COMMIT = 1_500


@pyuvm.test()
class PartialStrobe(SkBaseTest):
    """Bursts into a FREE region at full load with a partial strobe on a middle row and
    on the last row: B is SLVERR, the region's pending count returns to zero, a commit
    right after B is accepted, and keys see the written rows and not the discarded ones."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
        live = rulegen.generate(LIVE_SET, id_space=rules)
        image = await control.load_tree(live, 0, 0, bounds[0])
        await control.arm(PROFILE, 0, image.descriptor)
        await control.commit_ok(PROFILE, 0b1)

        # two layouts of one rule set that differ only in their action words
        fresh = rulegen.generate(NEW_SET, id_space=rules)
        old_pairs = [(rule, marked_action(1, rule.rule_id)) for rule, _ in fresh]
        new_pairs = [(rule, marked_action(2, rule.rule_id, queue=5)) for rule, _ in fresh]
        old = build_tree(old_pairs, geometry.leaf_size, geometry, bounds[1], region=1, pipeline=0)
        new = build_tree(new_pairs, geometry.leaf_size, geometry, bounds[1], region=1, pipeline=0)
        assert old.descriptor == new.descriptor
        assert {item: data for item, data in old.memory.items() if item[0] != TARGET_ACTION} == {
            item: data for item, data in new.memory.items() if item[0] != TARGET_ACTION
        }, "the two layouts differ outside the action rows"
        action_rows = sorted(row for target, row in new.memory if target == TARGET_ACTION)
        assert len(action_rows) >= 2 * BURST_ROWS, f"only {len(action_rows)} action rows"
        leaf_slots = sorted(row for target, row in new.memory if target == TARGET_LEAF)

        keys = rulegen.hit_keys(live, 300, f"{self.seed}/live") + rulegen.hit_keys(
            fresh, 900, f"{self.seed}/new"
        )
        traffic = self.start_traffic(Pool(self.rng, keys).draw)
        await wait_cycles(self.dut, 100)
        await write_bursts(self.env, old.writes(), outstanding=2)

        # action rows: a partial strobe on row 3 of the first burst and on the last row
        # of the second, then leaf slots over several columns with one on a middle row
        errors_before = await control.counter(regs.COUNT_IMAGE_ERRORS)
        first = action_rows[0]
        runs = [
            (TARGET_ACTION, first, BURST_ROWS, BURST_ROWS // 2 - 1),
            (TARGET_ACTION, first + BURST_ROWS, BURST_ROWS, BURST_ROWS - 1),
            (TARGET_LEAF, leaf_slots[0], LEAF_ROWS, LEAF_ROWS // 2),
        ]
        discarded = set()
        written = set()
        last_record = None
        for target, start, rows, bad in runs:
            beats = TARGET_BEATS[target]
            data = b"".join(
                row_bytes(new.memory.get((target, start + index), 0), beats) for index in range(rows)
            )
            fault = StrobeFault(self.env.image.master, [bad * beats + beats // 2])
            count = len(self.env.image.bursts)
            resp = await self.env.image.write(image_address(target, 0, 1, start), data)
            fault.remove()
            burst = self.env.image.bursts[count]
            assert resp == SLVERR, f"burst at row {start} of target {target} answered {resp}"
            strobes = [index for index, strobe in enumerate(burst.strobes) if strobe != 0xFFFF]
            assert strobes == [bad * beats + beats // 2], f"partial strobes on beats {strobes}"
            state, pending = await region_state(control, 0, 1, target)
            assert (state, pending) == (0, 0), (
                f"region 1 state {state} with {pending} rows pending after the B at "
                f"cycle {burst.b_cycle}"
            )
            for index in range(rows):
                (discarded if index == bad else written).add((target, start + index))
            last_record = burst
        errors = await control.counter(regs.COUNT_IMAGE_ERRORS) - errors_before
        assert errors == len(runs), f"image error counter rose by {errors} for {len(runs)} bursts"

        # the rows the block now holds, and the rule actions they give
        memory = dict(old.memory)
        for item in written:
            if item in new.memory:
                memory[item] = new.memory[item]
        word_of = {action: word for word, action in new.actions.items()}
        old_action = dict(old_pairs)
        pairs = []
        stale = set()
        for rule, action in new.rules:
            row = word_of[action] // ACTION_WORDS_PER_ROW
            if (TARGET_ACTION, row) in written:
                pairs.append((rule, action))
            else:
                pairs.append((rule, old_action[rule]))
                if (TARGET_ACTION, row) in discarded:
                    stale.add(rule.rule_id)
        assert stale, "no rule takes its action from a discarded row"
        held = dataclasses.replace(new, memory=memory, rules=pairs)
        self.reference.image_written(held)

        # a commit naming the region straight after the last B
        log = ResultLog(self.env.scoreboard)
        await control.arm(PROFILE, 0, held.descriptor)
        record = await control.commit_ok(PROFILE, 0b1)
        check_commit_ack(record)
        self.logger.info(
            f"last strobe-fault B in cycle {last_record.b_cycle}, commit point {record.b_cycle}"
        )
        await wait_cycles(self.dut, AFTER_COMMIT)
        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)

        after = [entry for entry in log.between(record.b_cycle) if entry[3]["hit"]]
        kinds = {"written": 0, "discarded": 0}
        for _, _, expected, actual in after:
            kinds["discarded" if expected["rule_id"] in stale else "written"] += 1
        assert kinds["written"] and kinds["discarded"], f"keys after the commit: {kinds}"
        self.logger.info(f"hits after the commit by action row kind: {kinds}, {cycle_now()}")
