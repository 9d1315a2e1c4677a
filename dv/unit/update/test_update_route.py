"""Unit tests of route commits, alone and in order with profile commits."""

import os

from test_update import configure, fill, install, new_bench
from update_bench import MAX_ROUTE_TABLES, expect
from update_model import (
    ACTIVE,
    COMMIT_BAD_MASK,
    COMMIT_BAD_TABLE,
    COMMIT_NOT_ARMED,
    COMMIT_OK,
    COMMIT_REGION_BUSY,
    COMMIT_ROUTE_CONFLICT,
    COMMIT_ROWS_PENDING,
    DRAINING,
    FREE,
    MEM_CUT0,
    MEM_LEAF,
    RANGES,
    RETIRING,
)

import cocotb


async def route_install(bench, table, region, mems=(MEM_CUT0, MEM_LEAF)):
    """Writes a few rows into a free region of the last pipeline and commits it to a table."""
    last = bench.trees - 1
    for mem in mems:
        fill(bench, last, region, mem)
    await bench.settle()
    bench.arm_route(table, region)
    code = await bench.route_commit_and_wait(table)
    expect(code == COMMIT_OK, f"route table {table} into region {region} refused: {code}")


@cocotb.test()
async def route_commit_refusals(dut):
    bench = await new_bench(dut, 21)
    last = bench.trees - 1
    tables = bench.route_tables
    other = 0
    await configure(bench, pipelines=[last])

    # a table past the build is refused before its armed bit is looked at
    if tables < MAX_ROUTE_TABLES:
        for table in (tables, MAX_ROUTE_TABLES - 1):
            code = await bench.route_commit_and_wait(table)
            expect(code == COMMIT_BAD_TABLE, f"table {table} of {tables}: {code}")
    expect((await bench.route_commit_and_wait(0)) == COMMIT_NOT_ARMED, "table not armed")
    bench.arm_route(0, 127)
    expect((await bench.route_commit_and_wait(0)) == COMMIT_REGION_BUSY, "region past the table")

    # a region that a profile's tree holds in the same pipeline
    await install(bench, other, last, 0)
    bench.arm_route(0, 0)
    expect((await bench.route_commit_and_wait(0)) == COMMIT_REGION_BUSY, "profile's region")

    # rows held back from landing keep the region pending
    bench.mnt_rate = 0.0
    plan = fill(bench, last, 1, MEM_LEAF, count=2)
    await bench.run_until(lambda: plan.burst is not None, 40, "burst accepted")
    bench.arm_route(0, 1)
    expect((await bench.route_commit_and_wait(0)) == COMMIT_ROWS_PENDING, "rows pending")
    bench.mnt_rate = 1.0
    await bench.settle()
    expect((await bench.route_commit_and_wait(0)) == COMMIT_OK, "route commit after landing")
    expect(bench.model.region(last, 1).state == ACTIVE, "table's region not active")

    # the table's own current region named again stays active, with a new epoch
    epoch = bench.model.epoch
    bench.arm_route(0, 1)
    expect((await bench.route_commit_and_wait(0)) == COMMIT_OK, "re-commit of the current region")
    await bench.run(50)
    expect(bench.model.region(last, 1).state == ACTIVE and bench.model.epoch == (epoch + 1) & 0xFF,
           "re-committed table region left active")

    # neither another table nor a profile's tree may name the table's region
    if tables > 1:
        bench.arm_route(tables - 1, 1)
        code = await bench.route_commit_and_wait(tables - 1)
        expect(code == COMMIT_REGION_BUSY, f"second table on one region: {code}")
    bench.arm(other, last, 1)
    code = await bench.commit_and_wait(other, 1 << last)
    expect(code == COMMIT_REGION_BUSY, f"profile tree on a table's region: {code}")
    bench.desc[other][last]["armed"] = 0


@cocotb.test()
async def route_conflict(dut):
    """A profile whose staged route select enables a table may not keep a valid descriptor of
    the last pipeline current, and the other checks come first."""
    bench = await new_bench(dut, 22)
    last = bench.trees - 1
    router = bench.profiles - 1
    await configure(bench, pipelines=[last])
    await install(bench, router, last, 0)
    bench.route_enabled[router] = 1

    # commits that leave the last tree current
    code = await bench.commit_and_wait(router, 0, 1)
    expect(code == COMMIT_ROUTE_CONFLICT, f"spill commit beside a current last tree: {code}")
    if bench.trees > 1:
        bench.arm(router, 0, 0, valid=0)
        code = await bench.commit_and_wait(router, 1)
        expect(code == COMMIT_ROUTE_CONFLICT, f"commit of another tree: {code}")
        bench.desc[router][0]["armed"] = 0

    # a new valid last tree, and the checks ahead of the conflict
    fill(bench, last, 2, MEM_CUT0)
    await bench.settle()
    bench.arm(router, last, 2)
    code = await bench.commit_and_wait(router, 1 << last)
    expect(code == COMMIT_ROUTE_CONFLICT, f"new last tree: {code}")
    expect((await bench.commit_and_wait(router, 0)) == COMMIT_BAD_MASK, "bad mask first")
    bench.desc[router][last]["armed"] = 0
    expect((await bench.commit_and_wait(router, 1 << last)) == COMMIT_NOT_ARMED, "not armed first")
    bench.mnt_rate = 0.0
    plan = fill(bench, last, 2, MEM_CUT0, count=1, start=1)
    await bench.run_until(lambda: plan.burst is not None, 40, "burst accepted")
    bench.arm(router, last, 2)
    code = await bench.commit_and_wait(router, 1 << last)
    expect(code == COMMIT_ROWS_PENDING, f"rows pending first: {code}")
    bench.mnt_rate = 1.0
    await bench.settle()
    bench.arm(router, last, 127)
    code = await bench.commit_and_wait(router, 1 << last)
    expect(code == COMMIT_REGION_BUSY, f"region busy first: {code}")

    # another profile's select does not count
    if bench.profiles > 1:
        bench.route_enabled[router] = 0
        bench.route_enabled[0] = 1
        bench.arm(router, last, 2)
        code = await bench.commit_and_wait(router, 1 << last)
        expect(code == COMMIT_OK, f"commit with another profile routing: {code}")
        bench.route_enabled[0] = 0
        bench.route_enabled[router] = 1
        await bench.run(60)

    # taking the last tree out ends the conflict
    bench.arm(router, last, 0, valid=0)
    code = await bench.commit_and_wait(router, 1 << last)
    expect(code == COMMIT_OK, f"removal of the last tree: {code}")
    code = await bench.commit_and_wait(router, 0, 1)
    expect(code == COMMIT_OK, f"spill commit without a last tree: {code}")
    await bench.run(60)
    region = bench.free_regions(last)[0]
    bench.arm(router, last, region)
    code = await bench.commit_and_wait(router, 1 << last)
    expect(code == COMMIT_ROUTE_CONFLICT, f"last tree armed again while routing: {code}")
    bench.route_enabled[router] = 0
    code = await bench.commit_and_wait(router, 1 << last)
    expect(code == COMMIT_OK, f"last tree once routing is off: {code}")


@cocotb.test()
async def route_commit_activates_and_retires(dut):
    """A table's new region goes active at the commit point and its old one retires, drains at
    the root stage and is reclaimed once the keys that sampled it have left."""
    bench = await new_bench(dut, 23)
    last = bench.trees - 1
    table = bench.route_tables - 1
    await configure(bench, pipelines=[last])
    bench.keys.rate = 0.875
    await route_install(bench, table, 0)
    expect(bench.model.region(last, 0).state == ACTIVE, "first table region not active")
    await bench.run(40)

    await route_install(bench, table, 1)
    point = bench.now
    expect(bench.model.region(last, 1).state == ACTIVE, "new table region not active")

    # the retired region is held from the commit point on and freed after the drain
    plan = fill(bench, last, 0, MEM_CUT0, count=2)
    await bench.run(1)
    expect(bench.model.region(last, 0).state == RETIRING, "retired table region not retiring")
    await bench.run_until(lambda: bench.model.region(last, 0).state == DRAINING, 4, "draining")
    expect(bench.now == point + 2, f"draining {bench.now - point} cycles after the point")
    freed = None
    for _ in range(80):
        await bench.step()
        if freed is None and bench.model.region(last, 0).state == FREE:
            freed = bench.now
    expect(freed is not None and freed - point <= 40,
           f"region freed {None if freed is None else freed - point} cycles after the point")
    await bench.settle()
    expect(plan.handshake >= freed, f"held burst taken at {plan.handshake}, freed at {freed}")

    # two tables side by side, then one taken out
    if bench.route_tables > 1:
        await route_install(bench, 0, 0)
        expect(bench.model.region(last, 1).state == ACTIVE, "other table's region moved")
    bench.arm_route(table, 0, valid=0)
    expect((await bench.route_commit_and_wait(table)) == COMMIT_OK, "table removal")
    await bench.run(60)
    expect(bench.model.region(last, 1).state == FREE, "removed table's region not reclaimed")
    if bench.route_tables > 1:
        expect(bench.model.region(last, 0).state == ACTIVE, "remaining table's region retired")
    bench.keys.rate = 0.0
    await bench.run(60)


@cocotb.test()
async def route_and_profile_commit_order(dut):
    """Route and profile commits back to back at the control port's rate, each checked against
    the regions the one before it changed."""
    bench = await new_bench(dut, 24)
    last = bench.trees - 1
    profile = 0
    table = 0
    await configure(bench, pipelines=[last])
    bench.keys.rate = 0.875
    for region in range(bench.regions):
        fill(bench, last, region, MEM_CUT0)
    await bench.settle()

    # a region made active by a route commit is busy for the next profile commit
    bench.arm_route(table, 0)
    bench.arm(profile, last, 0)
    expect((await bench.route_commit_and_wait(table)) == COMMIT_OK, "route commit")
    first = bench.commit_results[-1][0]
    code = await bench.commit_and_wait(profile, 1 << last)
    expect(code == COMMIT_REGION_BUSY and bench.commit_requests[-1] == first + 2,
           f"profile commit {bench.commit_requests[-1] - first} cycles later: {code}")

    # and a region made active by a profile commit for the next route commit
    bench.arm(profile, last, 1)
    expect((await bench.commit_and_wait(profile, 1 << last)) == COMMIT_OK, "profile commit")
    bench.arm_route(table, 1)
    code = await bench.route_commit_and_wait(table)
    expect(code == COMMIT_REGION_BUSY, f"route commit on the profile's new region: {code}")

    # a region retired by either kind is busy for the other until it drains
    if bench.regions > 2:
        bench.arm(profile, last, 2)
        expect((await bench.commit_and_wait(profile, 1 << last)) == COMMIT_OK, "profile moves")
        bench.arm_route(table, 1)
        code = await bench.route_commit_and_wait(table)
        expect(code == COMMIT_REGION_BUSY, f"route commit on a retired region: {code}")
        await bench.run_until(lambda: bench.model.region(last, 1).state == FREE, 80, "drain")
        expect((await bench.route_commit_and_wait(table)) == COMMIT_OK, "after the drain")
        bench.arm(profile, last, 0)
        code = await bench.commit_and_wait(profile, 1 << last)
        expect(code == COMMIT_REGION_BUSY, f"profile commit on the table's retired region: {code}")
        await bench.run_until(lambda: bench.model.region(last, 0).state == FREE, 80, "drain")
        expect((await bench.commit_and_wait(profile, 1 << last)) == COMMIT_OK, "after the drain")

    # alternating kinds at the highest rate, every one a new epoch in order
    epoch = bench.model.epoch
    results = len(bench.commit_results)
    for index in range(8):
        if index % 2:
            bench.arm_route(table, bench.route_desc[table]["active_region"])
            code = await bench.route_commit_and_wait(table)
        else:
            code = await bench.commit_and_wait(profile, 0, 1)
        expect(code == COMMIT_OK, f"commit {index} of the alternating run: {code}")
    cycles = [cycle for cycle, _ in bench.commit_results[results:]]
    gaps = {b - a for a, b in zip(cycles, cycles[1:])}
    expect(bench.model.epoch == (epoch + 8) & 0xFF and len(gaps) == 1,
           f"epoch {bench.model.epoch} after {epoch}, response gaps {gaps}")
    bench.keys.rate = 0.0
    await bench.run(60)


@cocotb.test()
async def random_route_updates(dut):
    """Route commits to any table number, profile commits of the last tree and spill commits,
    with route selects switched on and off, under key traffic. Two profiles and mostly two tables
    take part, so that they meet often on the few regions of the last pipeline."""
    bench = await new_bench(dut, 25)
    rng = bench.rng
    last = bench.trees - 1
    profiles = min(2, bench.profiles)
    await configure(bench, pipelines=[last])
    bench.keys.rate = 0.875
    bench.mnt_rate, bench.b_rate, bench.w_rate = 0.6, 0.8, 0.9
    codes = {}
    for _ in range(int(os.environ.get("UPDATE_ROUNDS", "40"))):
        if rng.random() < 0.15:
            profile = rng.randrange(profiles)
            bench.route_enabled[profile] ^= 1
            continue
        free = bench.free_regions(last)
        region = rng.choice(free) if free and rng.random() < 0.8 else rng.randrange(bench.regions)
        for _ in range(rng.randint(0, 3)):
            fill(bench, last, region, rng.randrange(RANGES))
        valid = int(rng.random() > 0.25)
        route = rng.random() < 0.6
        if route:
            table = rng.randrange(min(bench.route_tables, 2)) if rng.random() < 0.8 else \
                rng.randrange(MAX_ROUTE_TABLES)
            if table < bench.route_tables and rng.random() < 0.9:
                bench.arm_route(table, region, valid)
        else:
            profile = rng.randrange(profiles)
            mask = 1 << last if rng.random() < 0.7 else 0
            spill = int(rng.random() < (0.3 if mask else 0.9))
            if mask:
                bench.arm(profile, last, region, valid)

        # rows may still be on their way, which keeps the region pending
        if rng.random() < 0.3:
            await bench.run(rng.randrange(12))
        else:
            await bench.settle()
        if route:
            code = await bench.route_commit_and_wait(table)
        else:
            code = await bench.commit_and_wait(profile, mask, spill)
        codes[code] = codes.get(code, 0) + 1
        await bench.run(rng.randrange(40))
    await bench.settle()
    bench.keys.rate = 0.0
    await bench.run(60)
    expect(int(dut.o_idle.value) == 1, "not idle at the end")
    expect(codes.get(COMMIT_OK, 0) > 0, f"no commit succeeded: {codes}")
    dut._log.info("commit codes %s, stats %s", codes, bench.stats)
