"""Stimulus timing for the directed cases of the protocol models' counterexamples."""

import os

from update_bench import Bench, expect
from update_model import COMMIT_OK, MEM_CUT0, OKAY, CheckError

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
ROWS = 32
ROOT_STAGE = 2
LAST_READ_STAGE = 34
# earliest and latest cycle, from the commit point, in which a retired region reads FREE
FREE_FIRST = 3
FREE_LAST = LAST_READ_STAGE + 1


def parameters(dut):
    return {name.lower(): int(getattr(dut, name).value)
            for name in ("PROFILES", "TREES", "LEAF_SIZE", "RULES", "REGIONS", "ROUTE_TABLES")}


class Race:
    """Bench with cut-0 bounds on every region of one pipeline and the measured latencies."""

    def __init__(self, bench):
        self.bench = bench
        self.tree = bench.trees - 1
        self.watch = 0
        self.aw_latency = None
        self.commit_latency = None

    async def setup(self, watch):
        bench = self.bench
        self.watch = watch
        bench.region_sweep = False
        bench.region_select = (self.tree, watch, MEM_CUT0)
        for region in range(bench.regions):
            ok = await bench.bounds_and_wait(self.tree, region, MEM_CUT0, ROWS * region,
                                             ROWS * region + ROWS - 1)
            expect(ok, f"bounds of region {region} refused")

        # address latency on a quiet port
        plan = self.write(bench.regions - 1, 0)
        await bench.settle()
        expect(plan.burst.final_resp() == OKAY, "calibration burst refused")
        self.aw_latency = plan.handshake - plan.offered

    def write(self, region, row):
        return self.bench.burst(MEM_CUT0, self.tree, region, ROWS * region + row, 1)

    async def install(self, profile, region):
        bench = self.bench
        bench.arm(profile, self.tree, region)
        code = await bench.commit_and_wait(profile, 1 << self.tree)
        expect(code == COMMIT_OK, f"install of region {region} refused: {code}")
        self.commit_latency = bench.commit_results[-1][0] - bench.commit_requests[-1]
        await bench.run(2)

    def state(self, region):
        return self.bench.model.region(self.tree, region).state

    def point(self):
        return self.bench.commit_results[-1][0]

    def code(self):
        return self.bench.commit_results[-1][1]


async def new_race(dut, salt, watch=0):
    bench = Bench(dut, **parameters(dut), seed=SEED * 1000 + salt)
    await bench.start()
    race = Race(bench)
    await race.setup(watch)
    return race


async def schedule(bench, actions, until, every=None):
    """Runs each (cycle, action) just before the step into its cycle, up to cycle until."""
    for cycle, _ in actions:
        expect(cycle > bench.now, f"action for cycle {cycle} planned at cycle {bench.now}")
    while bench.now < until:
        for cycle, action in actions:
            if cycle == bench.now + 1:
                action()
        await bench.step()
        if every is not None:
            every()


def offer(race, region, row, plans):
    def action():
        expect(race.bench.aw_current is None and not race.bench.aw_queue, "address port busy")
        plans.append(race.write(region, row))
    return action


def request(race, profile, mask, spill=0):
    def action():
        race.bench.commit(profile, mask, spill)
    return action


async def search(race, run_round, offsets, hit, what):
    """Runs rounds from reset at each stimulus offset until one gives the wanted collision."""
    tried = []
    for offset in offsets:
        await race.bench.settle()
        await race.bench.reset(2, init_delay=0)
        await race.setup(race.watch)
        result = await run_round(offset)
        if hit(result):
            return result
        # the last item of a round's result is its burst plan, left out of the message
        tried.append((offset, result[:-1]))
    raise CheckError(f"{what} never happened, offsets and results: {tried}")


async def install_and_arm(race, profile, region):
    bench = race.bench
    await race.install(0, 0)
    await bench.run(LAST_READ_STAGE + 4)
    bench.arm(profile, race.tree, region)
