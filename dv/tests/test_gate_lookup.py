import pyuvm
from skmodel import regs, rulegen
from skmodel.fields import PORT_MAX, VERDICT_PERMIT, VERDICT_QUEUE, Action, Rule, SpillEntry
from skmodel.rulegen import UDP
from deep_helpers import deep_tree, depth_census, threshold_keys

from env import coverage
from env.base_test import SkBaseTest, full_rate_faults
from env.control import Control
from lookup_checks import check_counters, check_identity

RULE_SET = "gate-deep-0"
PROFILE = 0
REGION = 0
SLOTS = 2
TREE_IDS = range(8, 72)
HIT_KEYS = 160
THRESHOLD_KEYS = 40
EDGE_KEYS = 24
SPILL_KEYS = 24
IDLE_PROFILE_KEYS = 24
BAD_PROFILE_KEYS = 16
SPILL_WIN_ID = 1
SPILL_CATCH_ID = 2
# the catch entry loses to every tree rule, so it is hit only by keys that miss the tree
CATCH_PRIORITY = 0xFFFF


@pyuvm.test()
class GateLookup(SkBaseTest):
    """A small deep IPv4 tree and two spill entries of one profile, short enough for the
    gate-level netlist: keys walk cut 0, cut 1, every split level, the leaf, both ends
    of the spill bank and the action read."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        await check_identity(self, control)
        geometry = self.reference.geometry
        spill_size = self.parameters["SPILL"]

        # tree and spill entries, committed together
        bounds = control.region_bounds(0, REGION, SLOTS)
        await control.set_bounds(0, REGION, bounds)
        pairs, image = deep_tree(RULE_SET, False, geometry, bounds, 0, REGION, TREE_IDS)
        await control.write_image(image)
        default = Action(verdict=VERDICT_PERMIT, rate_class=3, flow_mark=self.rng.getrandbits(16))
        await control.default_action(PROFILE, default)
        await control.arm(PROFILE, 0, image.descriptor)

        # first entry shadows one tree rule, last entry catches the tree's UDP misses
        shadowed = self.rng.choice(pairs)[0]
        win = shadowed.replace(priority=0, rule_id=SPILL_WIN_ID)
        catch = Rule(
            priority=CATCH_PRIORITY, rule_id=SPILL_CATCH_ID, proto_value=UDP, proto_mask=0xFF
        )
        entries = {0: win, spill_size - 1: catch}
        for entry, rule in entries.items():
            action = Action(verdict=VERDICT_QUEUE, queue=entry % 64, flow_mark=0xA500 | entry)
            await control.load_spill(entry, PROFILE, SpillEntry(rule, action))
        await control.commit_ok(PROFILE, 0b1, spill=True)
        status = await control.read(regs.COMMIT_STATUS)
        assert status & 0xF == regs.COMMIT_OK, f"COMMIT_STATUS {status:#x} after a good commit"

        # key mix
        keys = rulegen.hit_keys(pairs, HIT_KEYS, f"{self.seed}/hit", PROFILE)
        deepest, families = depth_census(image, keys)
        levels = dict(sorted(deepest.items(), key=str))
        self.logger.info(f"deepest levels {levels}, full-depth keys {dict(families)}")
        assert {"ipv4", "ipv6"} <= set(families), f"full-depth keys {dict(families)}"
        found, _ = threshold_keys(image, keys)
        keys += self.rng.sample(found, min(THRESHOLD_KEYS, len(found)))
        keys += rulegen.boundary_keys(pairs, EDGE_KEYS, f"{self.seed}/boundary", PROFILE)
        misses = rulegen.miss_keys(pairs, EDGE_KEYS, f"{self.seed}/miss", PROFILE)
        keys += misses
        keys += [key.replace(protocol=UDP) for key in misses[: SPILL_KEYS // 2]]
        keys += rulegen.hit_keys([win], SPILL_KEYS, f"{self.seed}/spill", PROFILE)
        profiles = self.parameters["PROFILES"]
        for index, key in enumerate(rulegen.random_keys(IDLE_PROFILE_KEYS, f"{self.seed}/idle")):
            keys.append(key.replace(profile=1 + index % (profiles - 1)))
        for key in rulegen.random_keys(BAD_PROFILE_KEYS, f"{self.seed}/bad"):
            keys.append(key.replace(profile=self.rng.randrange(profiles, 64)))
        keys.append(keys[0].replace(src_port=0, dst_port=PORT_MAX))
        self.rng.shuffle(keys)

        first = len(self.env.keys.monitor.cycles)
        await self.send_keys([(key, key.to_int()) for key in keys])
        cycles = self.env.keys.monitor.cycles[first:]
        await self.drain()

        # seven keys in every eight cycles
        faults = full_rate_faults(cycles, cycles[0], cycles[-1])
        assert not faults, f"{len(faults)} windows without seven keys, first at {faults[0]}"
        await check_counters(self, control, keys)
        assert self.dut.irq.value == 0, "interrupt raised with INT_ENABLE clear"

        # both spill entries won at least once, each over its own level
        model = self.reference.model
        accepted = self.env.scoreboard.accepted
        results = [model.classify(accept.key, accept.cycle) for accept in accepted]
        winners = {result.rule_id for result in results if result.spill_hit}
        assert {SPILL_WIN_ID, SPILL_CATCH_ID} <= winners, f"spill winners {sorted(winners)}"

        start = self.coverage_start
        # The leaf bin counts only trees that are a single leaf. This tree's leaves are
        # read by the full-depth keys counted above.
        depth_bins = [f"p0.{level}" for level in coverage.TREE_LEVELS if level != "leaf"]
        coverage.require_bins("sk.tree.depth", depth_bins, start)
        coverage.require_bins("sk.key.family", ["ipv4", "ipv6"], start)
        coverage.require_bins("sk.result.kind", ["hit", "miss", "spill_hit", "err_bad_key"], start)
        coverage.require_bins("sk.result.latency", ["exact"], start)
        coverage.require_bins("sk.corner", ["split_threshold", "port_0", "port_65535"], start)
