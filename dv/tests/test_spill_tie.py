import pyuvm
from skmodel import rulegen
from skmodel.fields import VERDICT_DROP, VERDICT_PERMIT, Rule, SpillEntry, ipv4_prefix
from skmodel.refmodel import LATENCY
from update_helpers import (
    Pool,
    ResultLog,
    check_every_latency,
    marked_action,
    renumber,
    spare_ids,
)

from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

PROFILE = 1
RULE_SET = "acl-small-141"
TCP = 6
IPV6_NET = 0x20010DB8_00AA << 80

# priority, tree rule ID, spill rule ID and match of each case
CASES = (
    (
        50,
        100,
        100,
        {"src": ipv4_prefix(0xC0000200, 24), "dst": ipv4_prefix(0xC6336400, 24), "port": 443},
    ),
    (
        60,
        200,
        201,
        {"src": ipv4_prefix(0xC0000300, 24), "dst": ipv4_prefix(0xC6336500, 24), "port": 80},
    ),
    (
        70,
        301,
        300,
        {"src": ipv4_prefix(0xC0000400, 24), "dst": ipv4_prefix(0xC6336600, 24), "port": 22},
    ),
    (80, 400, 400, {"src": (IPV6_NET, 64), "dst": (IPV6_NET | 1 << 64, 64), "port": 53}),
)
PATCH = 0


def case_rule(priority, rule_id, match):
    return Rule(
        src_value=match["src"][0],
        src_len=match["src"][1],
        dst_value=match["dst"][0],
        dst_len=match["dst"][1],
        dst_port_lo=match["port"],
        dst_port_hi=match["port"],
        proto_value=TCP,
        proto_mask=0xFF,
        priority=priority,
        rule_id=rule_id,
    )


@pyuvm.test()
class SpillTie(SkBaseTest):
    """A spill entry with the match, priority and rule ID of a tree rule but another
    action, committed together with the tree, wins; unequal rule IDs decide as usual."""

    async def body(self):
        control = Control(self.env)
        log = ResultLog(self.env.scoreboard)
        await self.wait_init()
        rules = self.parameters["RULES"]

        # case rules ahead of a generated set
        cases = []
        for index, (priority, tree_id, spill_id, match) in enumerate(CASES):
            tree_rule = case_rule(priority, tree_id, match)
            spill_rule = case_rule(priority, spill_id, match)
            tree_action = marked_action(VERDICT_PERMIT, 0x7100 + index)
            spill_action = marked_action(VERDICT_DROP, 0x7200 + index)
            cases.append((tree_rule, tree_action, SpillEntry(spill_rule, spill_action)))
        reserved = [(case[0], case[1]) for case in cases] + [(case[2].rule, None) for case in cases]
        generated = rulegen.generate(RULE_SET, id_space=rules, first_priority=200)
        generated = renumber(generated, spare_ids(reserved, rules, len(generated), self.seed))
        pairs = [(tree_rule, tree_action) for tree_rule, tree_action, _ in cases] + generated

        bounds = control.region_bounds(0, 0, 2)
        await control.set_bounds(0, 0, bounds)
        image = await control.load_tree(pairs, 0, 0, bounds)
        placed = {rule.rule_id for rule, _ in image.rules}
        assert all(
            tree_rule.rule_id in placed for tree_rule, _, _ in cases
        ), "a case rule was not placed"

        keys = []
        for index, (tree_rule, _, _) in enumerate(cases):
            keys += rulegen.hit_keys([tree_rule], 150, f"{self.seed}/case{index}", PROFILE)
        keys += rulegen.hit_keys(generated, 200, f"{self.seed}/tree", PROFILE)
        traffic = self.start_traffic(Pool(self.rng, keys).draw, chunk=16)
        await wait_cycles(self.dut, 60)

        # tree and spill entries in one commit
        for entry, (_, _, spill) in enumerate(cases):
            await control.load_spill(entry, PROFILE, spill)
        await control.arm(PROFILE, 0, image.descriptor)
        together = await control.commit_ok(PROFILE, 0b1, spill=True)
        await wait_cycles(self.dut, 2 * LATENCY)

        # without the patch the tree rule wins again
        await control.disarm_spill(PATCH)
        unpatched = await control.commit_ok(PROFILE, 0, spill=True)
        await wait_cycles(self.dut, 2 * LATENCY)

        # and the patch goes back in once its entry has drained
        await control.load_spill(PATCH, PROFILE, cases[PATCH][2])
        repatched = await control.commit_ok(PROFILE, 0, spill=True)
        await wait_cycles(self.dut, 2 * LATENCY)
        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)

        end = log.entries[-1][0] + 1
        windows = (
            (together.b_cycle, unpatched.b_cycle, True),
            (unpatched.b_cycle, repatched.b_cycle, False),
            (repatched.b_cycle, end, True),
        )
        for first, last, patched in windows:
            for index, (tree_rule, tree_action, spill) in enumerate(cases):
                spill_wins = spill.rule.rank <= tree_rule.rank and (patched or index != PATCH)
                winner, action = (
                    (spill.rule, spill.action) if spill_wins else (tree_rule, tree_action)
                )
                seen = [
                    actual
                    for _, key, _, actual in log.between(first, last, PROFILE)
                    if tree_rule.matches(key)
                ]
                assert seen, f"case {index}: no key in cycles {first} to {last}"
                for actual in seen:
                    got = (
                        actual["hit"],
                        actual["spill_hit"],
                        actual["rule_id"],
                        actual["verdict"],
                        actual["flow_mark"],
                    )
                    wanted = (1, int(spill_wins), winner.rule_id, action.verdict, action.flow_mark)
                    assert got == wanted, (
                        f"case {index} in cycles {first} to {last}: (hit, spill_hit, rule_id, "
                        f"verdict, flow_mark) {got}, expected {wanted}"
                    )
