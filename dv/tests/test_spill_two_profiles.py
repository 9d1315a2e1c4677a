import pyuvm
from skmodel import regs, rulegen
from skmodel.fields import VERDICT_QUEUE, Action, SpillEntry
from skmodel.refmodel import LATENCY

from env.axi_agents import OKAY, SLVERR
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

PROFILES = (1, 2)
ROUNDS = 12


@pyuvm.test()
class SpillTwoProfiles(SkBaseTest):
    """Interleaved spill loads, disarms and commits of two profiles on one bank."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        spill_size = self.parameters["SPILL"]
        rules = rulegen.generate("ipc-small-71", id_space=self.parameters["RULES"], catch_all=False)
        candidates = [rule for rule, _ in rules]
        pool = []
        for profile in PROFILES:
            pool += rulegen.random_keys(50, f"{self.seed}/random/{profile}", profile)
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))

        owner = {}
        for round_index in range(ROUNDS):
            profile = PROFILES[round_index % 2]
            entry = self.rng.randrange(spill_size)
            rule = candidates[self.rng.randrange(40)].replace(
                priority=self.rng.randrange(4), rule_id=1000 + round_index
            )
            patch = SpillEntry(rule, Action(verdict=VERDICT_QUEUE, queue=round_index))
            for keyed in PROFILES:
                pool += rulegen.hit_keys([rule], 40, f"{self.seed}/{round_index}/{keyed}", keyed)
            records = await control.burst_writes(control.spill_writes(entry, profile, patch))
            load = records[-1]
            bank = self.reference.model.spill_bank
            if entry in owner and bank.active[entry]:
                assert load.resp == SLVERR, f"load into active entry {entry} answered {load.resp}"
            if load.resp == OKAY:
                owner[entry] = profile
            if self.rng.random() < 0.4 and owner:
                victim = self.rng.choice(sorted(owner))
                await control.disarm_spill(victim)
            await control.commit_ok(profile, 0, spill=True)
            await wait_cycles(self.dut, self.rng.choice((4, 20, LATENCY + 4)))

        await traffic.stop()
        await self.drain()
        assert self.env.scoreboard.kinds["spill_hit"], "no key hit a spill rule"
        status = await control.read(regs.COMMIT_STATUS)
        assert status >> 16 == 0, f"{status >> 16} commits refused"
