import pyuvm
from skmodel import regs, rulegen
from skmodel.fields import VERDICT_QUEUE, Action, SpillEntry
from skmodel.refmodel import LATENCY

from env.axi_agents import OKAY
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

RULE_SETS = ("acl-small-91", "acl-small-92")
ROUNDS = 6
# the control port executes nothing after a COMMIT until this many cycles after its B
COMMIT_GAP = 2


@pyuvm.test()
class CommitThenWrite(SkBaseTest):
    """Descriptor writes, disarms and default-action writes issued right behind a commit
    act on the next version only."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        rules = self.parameters["RULES"]
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        sets = [rulegen.generate(name, id_space=rules, catch_all=False) for name in RULE_SETS]
        images = []
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
            images.append(await control.load_tree(sets[region], 0, region, bounds[region]))
        await control.arm(0, 0, images[0].descriptor)
        await control.commit_ok(0, 0b1)

        patch_rule = sets[0][3][0].replace(priority=0, rule_id=rules - 1)
        patch = SpillEntry(patch_rule, Action(verdict=VERDICT_QUEUE, queue=9))
        await control.burst_writes(control.spill_writes(0, 0, patch))
        await control.commit_ok(0, 0, spill=True)

        pool = rulegen.hit_keys(sets[0], 300, self.seed) + rulegen.hit_keys(
            sets[1], 300, self.seed + 1
        )
        pool += rulegen.hit_keys([patch_rule], 100, self.seed + 2)
        pool += rulegen.miss_keys(sets[0] + sets[1], 100, self.seed + 3)
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))

        active = 0
        for index in range(ROUNDS):
            shadow = active ^ 1
            await control.arm(0, 0, images[shadow].descriptor)
            low, high = images[active].descriptor.data_words()
            # commit, then at once re-arm the old tree, disarm the patch and stage a default
            writes = [
                (regs.COMMIT, regs.COMMIT_WORD(0, 0b1, 1)),
                (regs.DESC_DATA0, low),
                (regs.DESC_DATA1, high),
                (regs.DESC_WRITE, regs.DESC_WRITE_WORD(0, 0)),
                (regs.SPILL_DISARM, 0) if index % 2 == 0 else (regs.SPILL_SELECT, 0),
                (regs.DEFAULT_ACTION(0), Action(verdict=index % 4, flow_mark=index).to_int()),
            ]
            records = await control.burst_writes(writes)
            assert all(record.resp == OKAY for record in records), [r.resp for r in records]
            commit = records[0]
            after = min(record.b_cycle for record in records[1:])
            assert (
                after >= commit.b_cycle + COMMIT_GAP
            ), f"write after a commit answered {after - commit.b_cycle} cycles after its B"
            active = shadow
            await wait_cycles(self.dut, LATENCY + 20)
            # the commit of this round retired the entry disarmed in the round before
            if index % 2 == 1:
                records = await control.burst_writes(control.spill_writes(0, 0, patch))
                assert records[-1].resp == OKAY, "reload of a drained spill entry refused"
            await wait_cycles(self.dut, LATENCY + 8)

        await traffic.stop()
        await self.drain()
