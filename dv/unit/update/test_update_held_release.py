"""A held image write and a commit naming its region, both in the cycle the region frees."""

from update_race import new_race, request, schedule, search
from update_bench import expect
from update_model import COMMIT_OK, COMMIT_ROWS_PENDING, DRAINING, EPOCH_MASK, FREE, OKAY

import cocotb


@cocotb.test()
async def held_write_released_as_region_frees(dut):
    """A write held on a draining region meets a commit naming that region, evaluated in the
    first cycle the region reads FREE. The write must win and the commit be refused."""
    race = await new_race(dut, 2, watch=0)
    bench = race.bench
    tree = race.tree

    async def run_round(offset):
        await race.install(0, 0)

        # retire region 0 and keep an older key in flight
        epoch = bench.model.epoch
        new = (epoch + 1) & EPOCH_MASK
        bench.drain_override = (new, 1, epoch)
        await race.install(0, 1)
        plan = race.write(0, 0)
        await bench.run(20)
        expect(plan.handshake < 0 and race.state(0) == DRAINING and plan.offered > 0,
               f"write not held: handshake {plan.handshake}, state {race.state(0)}")

        bench.arm(0, tree, 0)
        start = bench.now + 8
        states = {}

        def keys_leave():
            bench.drain_override = (new, 1, new)

        await schedule(bench, [(start + offset, keys_leave), (start, request(race, 0, 1 << tree))],
                       start + 12, every=lambda: states.setdefault(bench.now, race.state(0)))
        bench.drain_override = None
        first_free = min(c for c, s in states.items() if s == FREE)
        return race.point() - 1 - first_free, first_free, race.code(), plan

    distance, first_free, code, plan = await search(
        race, run_round, range(-2, 8), lambda r: r[0] == 0, "commit evaluated as the region frees")
    await bench.settle()
    resp = plan.burst.final_resp()
    dut._log.info("write offered at %d, region FREE from %d, commit requested at %d with its"
                  " point at %d, held write taken at %d, commit %d, write %d", plan.offered,
                  first_free, bench.commit_requests[-1], race.point(), plan.handshake, code, resp)
    expect(code == COMMIT_ROWS_PENDING and resp == OKAY,
           f"commit evaluated in {first_free}, the first cycle region 0 reads FREE, answered"
           f" {code} and the held write answered {resp} (taken in {plan.handshake});"
           f" expected {COMMIT_ROWS_PENDING} and {OKAY}")
    code = await bench.commit_and_wait(0, 1 << tree)
    expect(code == COMMIT_OK, f"commit after the landing: {code}")
