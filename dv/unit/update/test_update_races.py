"""Directed cases of the update engine for the protocol models' counterexamples."""

from update_bench import expect
from update_model import (
    ACTIVE,
    COMMIT_OK,
    COMMIT_ROWS_PENDING,
    DRAINING,
    EPOCH_MASK,
    FREE,
    MEM_CUT0,
    OKAY,
    RETIRING,
    SLVERR,
    epoch_older,
)
from update_race import (
    FREE_FIRST,
    FREE_LAST,
    LAST_READ_STAGE,
    ROOT_STAGE,
    ROWS,
    install_and_arm,
    new_race,
    offer,
    request,
    schedule,
    search,
)

import cocotb


@cocotb.test()
async def row_accepted_in_commit_evaluation(dut):
    """Image address handshake for the region being installed, in the cycle the commit is
    evaluated (refused commit), from the commit point on (refused write) and earlier with the row
    still unwritten at the evaluation (refused commit)."""
    race = await new_race(dut, 1, watch=1)
    bench = race.bench
    tree = race.tree

    async def run_round(offset):
        await install_and_arm(race, 1, 1)
        start = bench.now + 8
        plans = []
        await schedule(bench, [(start, request(race, 1, 1 << tree)),
                               (start + offset, offer(race, 1, 0, plans))], start + 10)
        await bench.run_until(lambda: plans[0].handshake >= 0, 20, "handshake")
        return plans[0].handshake - race.point(), race.point(), race.code(), plans[0]

    # handshake in the evaluation cycle, with rows landing as early as they can
    _, point, code, plan = await search(race, run_round, range(-5, 6), lambda r: r[0] == -1,
                                        "handshake in the evaluation")
    expect(code == COMMIT_ROWS_PENDING, f"commit answered {code}")
    await bench.settle()
    expect(plan.burst.final_resp() == OKAY, f"write answered {plan.burst.final_resp()}")
    landed = [cycle for cycle, _, row in bench.landings if row == ROWS]
    expect(landed and landed[-1] >= point, f"row landed at {landed}, commit point {point}")
    dut._log.info("handshake %d, commit point %d, row landed at %d", plan.handshake, point,
                  landed[-1])
    code = await bench.commit_and_wait(1, 1 << tree)
    expect(code == COMMIT_OK and race.state(1) == ACTIVE, f"commit after the landing: {code}")

    # the first handshake from the commit point on finds the region active
    distance, point, code, plan = await search(race, run_round, range(-3, 8), lambda r: r[0] >= 0,
                                               "handshake from the point on")
    dut._log.info("first handshake from the point on at T%+d", distance)
    expect(code == COMMIT_OK, f"commit answered {code}")
    await bench.settle()
    expect(plan.burst.final_resp() == SLVERR, f"write answered {plan.burst.final_resp()}")

    # an earlier handshake whose row is still unwritten at the evaluation
    await bench.reset(2, init_delay=0)
    await race.setup(1)
    await install_and_arm(race, 1, 1)
    bench.mnt_rate = 0.0
    plan = race.write(1, 1)
    await bench.run_until(lambda: plan.handshake >= 0, 20, "handshake")
    await bench.run(4)
    count = len(bench.commit_results)
    bench.commit(1, 1 << tree)
    pending = {}
    while len(bench.commit_results) == count:
        await bench.step()
        pending[bench.now] = bench.model.region(tree, 1).pending
        expect(bench.now < plan.handshake + 20, "no commit response")
    evaluation = race.point() - 1
    landed = [cycle for cycle, _, row in bench.landings if row == ROWS + 1]
    expect(pending[evaluation] > 0 and not landed,
           f"{pending[evaluation]} rows pending at the evaluation, row landed at {landed}")
    expect(race.code() == COMMIT_ROWS_PENDING, f"commit answered {race.code()}")
    bench.mnt_rate = 1.0
    await bench.settle()
    code = await bench.commit_and_wait(1, 1 << tree)
    expect(code == COMMIT_OK, f"commit after the landing: {code}")


@cocotb.test()
async def retired_region_write_held(dut):
    """A write to the region a commit retires, taken one cycle before the commit point
    (refused), or waiting in the point and the cycle after it (held, then taken)."""
    race = await new_race(dut, 3, watch=0)
    bench = race.bench
    tree = race.tree
    bench.keys.rate = 0.875

    async def run_round(offset):
        await install_and_arm(race, 0, 1)
        start = bench.now + 8
        plans = []
        await schedule(bench, [(start, request(race, 0, 1 << tree)),
                               (start + offset, offer(race, 0, 0, plans))], start + 6)
        await bench.run_until(lambda: bench.model.commit is None, 8, "commit response")
        plan = plans[0]
        point = race.point()
        expect(race.code() == COMMIT_OK, f"commit answered {race.code()}")
        freed = None
        while plan.handshake < 0:
            await bench.step()
            if freed is None and race.state(0) == FREE:
                freed = bench.now
            expect(bench.now < point + FREE_LAST + 8, "held write never taken")
        return plan.offered - point, plan.handshake - point, freed, plan

    # refused while the region is still ACTIVE
    _, handshake, _, plan = await search(race, run_round, range(-5, 4), lambda r: r[1] == -1,
                                         "handshake before the point")
    await bench.settle()
    expect(plan.burst.final_resp() == SLVERR, f"write answered {plan.burst.final_resp()}")

    # offered in time for a handshake in the point, or in the cycle after it
    for distance in (0, 1):
        offered, handshake, freed, plan = await search(
            race, run_round, range(-3, 6),
            lambda r, d=distance: r[0] == d - race.aw_latency,
            f"offer for a handshake in T+{distance}")
        await bench.settle()
        point = plan.offered - offered
        expect(handshake > 1 and freed is not None and plan.handshake >= freed and
               freed - point <= FREE_LAST and plan.burst.final_resp() == OKAY,
               f"write offered at T{offered:+d}: taken at T{handshake:+d}, region FREE at"
               f" {None if freed is None else freed - point}, answered {plan.burst.final_resp()}")


@cocotb.test()
async def second_commit_at_hold_limit(dut):
    """A descriptor written and committed as soon as the control port allows after a commit
    retires the region that commit installed, and writes to either retired region are held."""
    race = await new_race(dut, 4, watch=1)
    bench = race.bench
    tree = race.tree
    bench.keys.rate = 0.875
    await race.install(0, 0)
    bench.arm(0, tree, 1)
    first = await bench.commit_and_wait(0, 1 << tree)
    point = race.point()
    expect(first == COMMIT_OK and race.state(0) == RETIRING, f"first commit: {first}")

    # the control port's first write after the hold, then the commit
    plans = []
    await schedule(bench, [(point + 2, lambda: bench.arm(0, tree, 2)),
                           (point + 3, request(race, 0, 1 << tree)),
                           (point + 4 + race.commit_latency - race.aw_latency,
                            offer(race, 1, 0, plans))],
                   point + 3 + race.commit_latency)
    second = race.point()
    expect(bench.commit_requests[-1] == point + 3 and race.code() == COMMIT_OK,
           f"second commit requested at {bench.commit_requests[-1]}, code {race.code()}")
    expect(plans[0].offered == second + 1 - race.aw_latency, "write to region 1 not offered")
    await bench.step()
    expect(bench.applies[-2:] == [point + 1, second + 1], f"applies at {bench.applies[-2:]}")
    expect(race.state(1) == RETIRING and race.state(2) == ACTIVE and race.state(0) != FREE,
           f"states {race.state(0)}, {race.state(1)}, {race.state(2)}")
    later = race.write(0, 1)
    freed = {}
    while later.handshake < 0:
        await bench.step()
        for region in (0, 1):
            if region not in freed and race.state(region) == FREE:
                freed[region] = bench.now
        expect(bench.now < second + FREE_LAST + 16, "held writes never taken")
    await bench.settle()
    expect(0 in freed and 1 in freed and freed[0] - point <= FREE_LAST and
           freed[1] - second <= FREE_LAST, f"regions freed at {freed}, points {point} and {second}")
    expect(plans[0].handshake > second + 1 and plans[0].burst.final_resp() == OKAY and
           later.burst.final_resp() == OKAY, "held writes refused or taken early")


async def retire_with_keys(race, offsets):
    """Retires region 0 with keys accepted only at the given offsets from the commit point.
    Returns the commit point and the first cycle in which region 0 reads FREE."""
    bench = race.bench
    tree = race.tree
    await bench.reset(2, init_delay=0)
    await race.setup(0)
    await race.install(0, 0)
    await bench.run(LAST_READ_STAGE + 4)
    expect(not bench.keys.keys, "keys left in flight")
    bench.arm(0, tree, 1)
    old_epoch = bench.model.epoch
    start = bench.now + 8
    point = start + race.commit_latency
    bench.keys.accept_at = {point + offset for offset in offsets}
    sampled = {}
    history = []

    def watch():
        history.append((bench.now, race.state(0)))
        for key in bench.keys.keys:
            if key.accept + ROOT_STAGE == bench.now:
                sampled[key.accept - point] = (key.epoch, key.holds)

    await schedule(bench, [(start, request(race, 0, 1 << tree))], point + FREE_LAST + 4,
                   every=watch)
    expect(race.point() == point and race.code() == COMMIT_OK, "commit point missed")
    expect(sorted(sampled) == sorted(offsets),
           f"keys sampled the root at offsets {sorted(sampled)}")
    for offset, (epoch, holds) in sampled.items():
        before = offset < 0
        expect((epoch == old_epoch) == before and ((tree, 0) in holds) == before,
               f"key at {offset} sampled epoch {epoch} and regions {holds}")
    freed = next((cycle for cycle, state in history if state == FREE), None)
    return point, freed


@cocotb.test()
async def retired_region_drains_after_old_keys(dut):
    """Keys accepted just before the commit point sample the retired region after the point,
    so its drain may not start at the point."""
    race = await new_race(dut, 5, watch=0)
    bench = race.bench
    results = {}
    for offsets in ((), (-1,), (-2, -1, 0, 1)):
        point, freed = await retire_with_keys(race, offsets)
        expect(freed is not None, f"keys {offsets}: region 0 never freed")
        distance = freed - point
        results[offsets] = distance
        held = [o for o in offsets if o < 0]
        earliest = max([FREE_FIRST] + [o + LAST_READ_STAGE + 1 for o in held])
        expect(earliest <= distance <= FREE_LAST,
               f"keys {offsets}: region 0 FREE {distance} cycles after the point, allowed"
               f" {earliest} to {FREE_LAST}")
    dut._log.info("region FREE after the commit point, by key offsets: %s", results)


@cocotb.test()
async def commit_apply_at_root_stage(dut):
    """The apply follows the point by one cycle, the retired region records the new epoch
    there, and it stays DRAINING while the root still shows the old epoch."""
    race = await new_race(dut, 6, watch=0)
    bench = race.bench
    tree = race.tree
    await race.install(0, 0)

    # a commit of the spill bank and default action alone
    epoch = bench.model.epoch
    code = await bench.commit_and_wait(0, 0, 1)
    point = race.point()
    await bench.run(3)
    expect(code == COMMIT_OK and bench.applies[-1] == point + 1 and
           bench.model.epoch == (epoch + 1) & EPOCH_MASK,
           f"spill commit {code}, point {point}, applies {bench.applies[-2:]}")

    # the root keeps the old epoch until a chosen cycle, with no key in flight
    for hold in (1, 6):
        epoch = bench.model.epoch
        new = (epoch + 1) & EPOCH_MASK
        bench.drain_override = (epoch, 0, epoch)
        current = bench.desc[0][tree]["active_region"]
        retired, fresh = current, 1 - current
        bench.region_select = (tree, retired, MEM_CUT0)
        bench.arm(0, tree, fresh)
        start = bench.now + 4
        point = start + race.commit_latency
        moved = point + ROOT_STAGE + hold - 1
        states = {}

        def root_moves(value=new):
            bench.drain_override = (value, 0, value)

        await schedule(bench, [(start, request(race, 0, 1 << tree)), (moved, root_moves)],
                       point + FREE_LAST,
                       every=lambda: states.setdefault(bench.now, race.state(retired)))
        expect(race.point() == point and race.code() == COMMIT_OK, "commit point missed")
        expect(bench.applies[-1] == point + 1, f"apply at {bench.applies[-1]}, point {point}")
        expect(bench.model.region(tree, retired).epoch == new, "retired region's epoch")
        expect(all(states[c] in (RETIRING, DRAINING) for c in range(point, moved)),
               f"region freed before the root moved at {moved}: {states}")
        freed = min(c for c, s in states.items() if s == FREE)
        expect(freed == moved + 1, f"region FREE at {freed}, root moved at {moved}")
        bench.drain_override = None
        await bench.run(4)


@cocotb.test()
async def epoch_wrap_with_old_key(dut):
    """A region retired just before the epoch wraps waits for keys of the epoch before it,
    while commits at the highest rate carry the root epoch past zero."""
    race = await new_race(dut, 7, watch=0)
    bench = race.bench
    tree = race.tree
    await race.install(0, 0)
    while bench.model.epoch != 0xFD:
        expect((await bench.commit_and_wait(0, 0, 1)) == COMMIT_OK, "spill commit refused")
    bench.keys.rate = 0.875
    await bench.run(LAST_READ_STAGE + 4)
    bench.arm(0, tree, 1)
    expect((await bench.commit_and_wait(0, 1 << tree)) == COMMIT_OK, "tree commit refused")
    point = race.point()
    old = [key for key in bench.keys.keys if key.accept < point]
    expect(old and race.state(0) == RETIRING, "no key accepted before the commit point")
    wrapped = None
    freed = None
    while freed is None:
        if bench.commit_next is None and bench.model.commit is None:
            bench.commit(0, 0, 1)
        await bench.step()
        if wrapped is None and bench.keys.root_epoch < 0x80:
            wrapped = bench.now
        if race.state(0) == FREE:
            freed = bench.now
        expect(bench.now - point <= FREE_LAST, f"region not freed by {bench.now - point}")
    holders = [key for key in old if key.accept + LAST_READ_STAGE >= wrapped]
    expect(wrapped is not None and wrapped < freed and holders,
           f"root wrapped at {wrapped}, region freed at {freed}, keys from before the point"
           f" still reading then: {len(holders)}")
    expect(epoch_older(0xFD, bench.model.region(tree, 0).epoch), "retired region's epoch")
    dut._log.info("commit point %d, root epoch wrapped at %d, region FREE at %d", point, wrapped,
                  freed)
    await bench.settle()
