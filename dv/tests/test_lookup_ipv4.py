import pyuvm
from skmodel import regs, rulegen
from skmodel.fields import VERDICT_PERMIT, Action

from env import coverage
from env.base_test import SkBaseTest, full_rate_faults
from env.control import Control
from lookup_checks import check_counters, check_identity

RULE_SET = "acl-medium-1"
TREE_KEYS = 1200
IDLE_PROFILE_KEYS = 60
BAD_PROFILE_KEYS = 40


@pyuvm.test()
class LookupIpv4(SkBaseTest):
    """One tree of profile 0 loaded through the image port, keys at full admitted load."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        await check_identity(self, control)

        # tree image and commit
        geometry = self.reference.geometry
        pairs = rulegen.generate(RULE_SET, id_space=geometry.rules)
        bounds = control.region_bounds(0, 0, 2)
        await control.set_bounds(0, 0, bounds)
        image = await control.load_tree(pairs, 0, 0, bounds)
        assert not image.unplaced, f"{len(image.unplaced)} rules did not fit the tree"
        default = Action(verdict=VERDICT_PERMIT, rate_class=5, flow_mark=self.rng.getrandbits(16))
        await control.default_action(0, default)
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)
        status = await control.read(regs.COMMIT_STATUS)
        assert status & 0xF == regs.COMMIT_OK, f"COMMIT_STATUS {status:#x} after a good commit"

        # key mix
        keys = rulegen.key_mix(pairs, [image], TREE_KEYS, self.seed, profile=0)
        profiles = self.parameters["PROFILES"]
        for index, key in enumerate(rulegen.random_keys(IDLE_PROFILE_KEYS, self.seed + 1)):
            keys.append(key.replace(profile=1 + index % (profiles - 1)))
        for key in rulegen.random_keys(BAD_PROFILE_KEYS, self.seed + 2):
            keys.append(key.replace(profile=self.rng.randrange(profiles, 64)))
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

        start = self.coverage_start
        coverage.require_bins("sk.key.window", [7], start)
        coverage.require_bins("sk.key.family", ["ipv4", "ipv6"], start)
        coverage.require_bins("sk.result.kind", ["hit", "miss", "err_bad_key"], start)
        coverage.require_bins("sk.result.latency", ["exact"], start)
        coverage.require_bins("sk.corner", ["full_wildcard", "split_threshold", "port_0"], start)
