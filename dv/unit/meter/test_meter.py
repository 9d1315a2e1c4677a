import cocotb

import meter_model as mm
from meter_bench import MeterBench

LANE_PATTERNS = {1: ["0to0"], 2: ["0to0", "0to1", "1to0", "1to1"]}
DISTANCES = [f"d{d}" for d in range(1, 9)] + ["dfar"]
COMMAND_OFFSETS = [f"{op}_{offset:+d}" for op in mm.OPS for offset in range(-6, 7) if offset]


async def start(dut, test, salt, sweep=True):
    bench = MeterBench(dut, test, salt)
    bench.set_sweep(sweep)
    await bench.reset()
    await bench.wait_init()
    return bench


async def apply(bench, profiles, limit=200):
    bench.stage(profiles)
    bench.apply_at = bench.cycle + 1
    start = bench.cycle
    while bench.apply_at is not None:
        await bench.step()
        assert bench.cycle - start < limit, "apply ready never rose"


async def command_latency(bench):
    """Cycles from a command's handshake to its execution with no key and no sweep."""
    sweep = bench.sweep
    bench.set_sweep(False)
    await bench.run(4)
    latencies = set()
    for index in (0, bench.rules - 1, 5):
        command = await bench.command(mm.READ, index)
        latencies.add(command.executed - command.taken)
    bench.set_sweep(sweep)
    assert len(latencies) == 1, f"idle command latencies {latencies}"
    return latencies.pop()


def distinct_rows(bench, count, avoid=()):
    rows = set()
    while len(rows) < count:
        row = bench.rng.randrange(bench.rules)
        if row not in avoid:
            rows.add(row)
    return sorted(rows)


class Traffic:
    """Keys on a few rows, by acceptance cycle."""

    def __init__(self, bench, rows, load=0.7, metered=0.85, mode="mixed", classes=None, lengths=None,
                 fill=0.8):
        self.bench = bench
        self.fill = fill
        self.rows = list(rows)
        self.load = load
        self.metered = metered
        self.mode = mode
        rng = bench.rng
        self.classes = classes or {
            row: rng.sample(range(1, 16), rng.choice([1, 1, 2])) for row in self.rows
        }
        self.lengths = lengths
        self.only_lane = rng.randrange(bench.lanes)

    def key(self, row):
        bench = self.bench
        rng = bench.rng
        metered = rng.random() < self.metered
        rate_class = rng.choice(self.classes[row]) if metered else rng.randrange(16)
        length = self.lengths(row) if self.lengths else bench.length()
        return mm.Key(bench.rule_for(row), length, rate_class, metered)

    def __call__(self, accepted):
        bench = self.bench
        rng = bench.rng
        if not self.rows or rng.random() > self.load:
            return None
        beat = [None] * bench.lanes
        shared = rng.choice(self.rows)
        for lane in range(bench.lanes):
            if self.mode == "one" and lane != self.only_lane:
                continue
            if self.mode == "both":
                beat[lane] = self.key(shared)
            elif rng.random() < self.fill:
                beat[lane] = self.key(rng.choice(self.rows))
        return beat


def planned_key(bench, row, lane, rate_class, length=None, metered=True):
    beat = [None] * bench.lanes
    beat[lane] = mm.Key(
        bench.rule_for(row), bench.length() if length is None else length, rate_class, metered
    )
    return beat


def merge_plan(bench, accepted, beat):
    """Add a planned beat, keeping lanes already planned."""
    if not bench.slot_free(accepted):
        return False
    old = bench.plan.get(accepted)
    if old is None:
        bench.plan[accepted] = beat
        return True
    for lane, key in enumerate(beat):
        if key is not None:
            if old[lane] is not None:
                return False
            old[lane] = key
    return True


@cocotb.test()
async def forwarding(dut):
    """Hits on two to four rows at every distance, in every lane pattern and color."""
    bench = await start(dut, "forwarding", 1)
    rng = bench.rng
    bins = [
        f"{distance}_{pattern}_{color}"
        for distance in DISTANCES
        for pattern in LANE_PATTERNS[bench.lanes]
        for color in mm.COLORS
    ]
    if bench.lanes > 1:
        bins += [f"pair_{color}" for color in mm.COLORS]
    bench.cover.declare("distance_lanes_color", bins)
    bench.cover.declare("class_change", ["same", "changed"])
    bench.cover.declare("unmetered_between", ["seen"])

    last = {}

    def classes(accepted, lane, index, key, outcome):
        before = last.get(index)
        if before is not None and not outcome.uncorrectable:
            bench.cover.hit("class_change", "same" if before == key.rate_class else "changed")
        last[index] = key.rate_class

    unmetered = {}

    def unmetered_hook(cycle):
        accepted = cycle - mm.STAGE_LOOP
        beat = bench.beats.get(accepted)
        if not beat:
            return
        for key in beat:
            if key is None:
                continue
            index = bench.model.index(key.rule_id)
            if not key.metered:
                unmetered[index] = accepted
            elif 0 < accepted - unmetered.get(index, -99) <= 4:
                bench.cover.hit("unmetered_between", "seen")

    bench.key_hooks.append(classes)
    bench.cycle_hooks.append(unmetered_hook)
    await apply(bench, bench.random_profiles())

    phases = 0
    while phases < 40 or (bench.cover.empty() and phases < 150):
        phases += 1
        rows = distinct_rows(bench, rng.randrange(2, 5))
        mode = rng.choice(["mixed", "both", "one"]) if bench.lanes > 1 else "mixed"
        bench.traffic = Traffic(
            bench, rows, load=rng.choice([0.25, 0.5, 0.8, 1.0]), metered=rng.choice([0.7, 0.95]),
            mode=mode,
        )
        await bench.run(rng.randrange(200, 500))
        if phases % 6 == 0:
            await apply(bench, bench.random_profiles())
    await bench.idle_until_quiet()
    bench.finish()


@cocotb.test()
async def commands(dut):
    """Reads, writes and resets at every offset from keys on their row, with the sweep on."""
    bench = await start(dut, "commands", 2)
    rng = bench.rng
    bench.cover.declare("command_offset", COMMAND_OFFSETS)
    bench.cover.declare("command_forwarded", ["forwarded", "memory"])
    latency = await command_latency(bench)
    await apply(bench, bench.random_profiles())
    rows = distinct_rows(bench, 4)
    background = Traffic(bench, rows, load=0.6)
    bench.traffic = background

    # rows with errors that only the sweep finds, between the commands
    bench.sweep_reports_allowed = True
    bench.cover.declare("outcome", ["sweep_corrected", "sweep_uncorrectable"])
    scrub_rows = distinct_rows(bench, 6, avoid=rows)

    async def plant():
        for row in scrub_rows:
            kind = rng.choice(["single", "double"])
            bench.arm(bank=rng.randrange(bench.banks), positions=flip_positions(bench, kind, "data"))
            await bench.command(mm.WRITE, row, bench.safe_row())

    await plant()
    rounds = 0
    while rounds < 400 or (bench.cover.empty() and rounds < 1000):
        rounds += 1
        if rounds % 100 == 0:
            await plant()
        row = rng.choice(rows)
        op = rng.choice([mm.READ, mm.READ, mm.WRITE, mm.RESET])
        target = bench.cycle + 46 + rng.randrange(4)
        position = target - mm.STAGE_LOOP
        bench.plan[position] = [None] * bench.lanes
        for offset in rng.sample([o for o in range(-6, 7) if o], rng.randrange(1, 6)):
            lane = rng.randrange(bench.lanes)
            rate_class = rng.choice(background.classes[row])
            merge_plan(bench, position + offset, planned_key(bench, row, lane, rate_class))
        new_row = None
        if op == mm.WRITE:
            new_row = bench.safe_row(rng.choice(background.classes[row] + [0]), target)
        command = bench.issue(op, row, new_row, delay=target - latency - bench.cycle)
        while command.executed is None:
            await bench.step()
        await bench.run(rng.randrange(0, 12))
        if rounds % 50 == 0:
            await apply(bench, bench.random_profiles())
            rows = distinct_rows(bench, 4, avoid=scrub_rows)
            background = Traffic(bench, rows, load=rng.choice([0.4, 0.8]))
            bench.traffic = background

    # commands back to back at full load: each within its bound, and sweep passes within theirs
    bench.cover.declare("flood", ["pass_ended"])
    bench.traffic = Traffic(bench, rows, load=1.0, fill=1.0)
    passes = len(bench.pass_cycles)
    flood = bench.cycle
    while len(bench.pass_cycles) < passes + 2:
        op = rng.choice([mm.READ, mm.WRITE, mm.RESET])
        await bench.command(op, rng.choice(rows), bench.safe_row() if op == mm.WRITE else None)
        assert bench.cycle - flood < 3 * 16 * bench.rules, "sweep stalled by commands"
    bench.cover.hit("flood", "pass_ended")
    dut._log.info(f"{len(bench.done_commands)} commands, passes ended at {bench.pass_cycles[-3:]}")
    bench.traffic = background
    await bench.sweep_passes(2)
    await bench.idle_until_quiet()
    left = bench.model.residual_errors()
    if left:
        bench.error(f"errors left after two sweep passes: {left}")
    bench.finish()


@cocotb.test()
async def applies(dut):
    """Profile applies at every offset from keys, staged changes around the pulse, clocks."""
    bench = await start(dut, "applies", 3)
    rng = bench.rng
    bench.cover.declare("apply_offset", [f"{offset:+d}" for offset in range(-3, 4)])
    bench.cover.declare("apply_timing", ["first_ready", "later"])
    classes = [1, 2, 3, 4]
    rows = distinct_rows(bench, 4)

    # a key's class swings between a profile that passes every frame and one that
    # passes none, so its color names the profile it used
    def swing(profiles):
        new = list(profiles)
        for k in classes:
            if rng.random() < 0.5:
                new[k] = mm.Profile(
                    rng.getrandbits(31), rng.getrandbits(31), (1 << 25) - 1, (1 << 25) - 1, rng.random() < 0.5
                )
            else:
                new[k] = mm.Profile(rng.getrandbits(31), rng.getrandbits(31), 0, 0, rng.random() < 0.5)
        return new

    def offsets(accepted, lane, index, key, outcome):
        if bench.last_apply is None:
            return
        offset = accepted - bench.last_apply
        if -3 <= offset <= 3 and key.length:
            bench.cover.hit("apply_offset", f"{offset:+d}")

    bench.key_hooks.append(offsets)
    bench.traffic = Traffic(
        bench, rows, load=0.9, metered=0.95, classes={row: classes for row in rows},
        lengths=lambda row: rng.choice([0, 64, 1500, 9000]),
    )
    current = bench.random_profiles()
    await apply(bench, current)
    rounds = 0
    while rounds < 80 or (bench.cover.empty() and rounds < 250):
        rounds += 1
        earliest = rng.random() < 0.3
        wait = 40 if earliest else rng.randrange(48, 90)
        pulse = bench.last_apply + wait
        staged = swing(current)

        def around(cycle, pulse=pulse, staged=staged):
            # the staged set changes in the pulse's own cycle and again two later
            if cycle == pulse:
                bench.stage(staged)
                bench.apply_at = cycle
            elif bench.last_apply is not None and cycle == bench.last_apply + 2:
                bench.stage(bench.random_profiles())

        bench.cycle_hooks.append(around)
        before = bench.apply_count
        while bench.apply_count == before or bench.cycle < bench.last_apply + 3:
            await bench.step()
            assert bench.cycle < pulse + 100, "apply not taken"
        bench.cycle_hooks.remove(around)
        bench.cover.hit("apply_timing", "first_ready" if bench.apply_was_first else "later")
        current = bench.settings.history[-1][1]
    await bench.idle_until_quiet()
    bench.finish()


def flip_positions(bench, kind, spot):
    rng = bench.rng
    data = 68 + bench.lanes - 1

    def position(where):
        if where == "tag":
            return 68
        if where == "check":
            return data + rng.randrange(7)
        if where == "parity":
            return data + 7
        return rng.randrange(68)

    first = position(spot)
    if kind == "single":
        return [first]
    while True:
        second = position(rng.choice(["data", "check", "parity"]))
        if second != first:
            return [first, second]


@cocotb.test()
async def errors(dut):
    """Single and double errors injected by writes and resets in every bank, keys at
    distances one to six and later, reads, repairs and the sweep."""
    bench = await start(dut, "errors", 4, sweep=False)
    rng = bench.rng
    spots = ["data", "check", "parity"] + (["tag"] if bench.lanes > 1 else [])
    kinds = ["single", "double"]
    bench.cover.declare(
        "injection", [f"b{b}_{k}_{s}" for b in range(bench.banks) for k in kinds for s in spots]
    )
    bench.cover.declare("first_key", [f"{k}_d{d}" for k in kinds for d in range(1, 7)])
    outcomes = [
        "key_corrected", "key_failed", "hidden", "read_corrected", "read_uncorrectable",
        "sweep_corrected", "sweep_uncorrectable", "other_memory", "read_kept_arm",
    ]
    if bench.lanes > 1:
        outcomes += ["repair", "repair_busy"]
        bench.cover.declare("tag_rule", ["equal_tag", "older_tag", "equal_other", "older_other"])
    bench.cover.declare("outcome", outcomes)
    bench.cover.declare("after_failure", [f"{mm.OPS[op]}_{gap}" for op, gap in after_failure_bins(bench)])
    combos = []
    latency = await command_latency(bench)
    profiles = [mm.Profile()] + [bench.random_profile("tight") for _ in range(1, 16)]
    await apply(bench, profiles)
    pool = distinct_rows(bench, 8)
    background = Traffic(bench, distinct_rows(bench, 6, avoid=pool), load=0.4)
    bench.traffic = background

    scenario = {}

    def first_key(accepted, lane, index, key, outcome):
        if scenario.get("seen") or scenario.get("position") is None:
            return
        if index == scenario.get("row"):
            distance = accepted - scenario["position"]
            if distance > 0:
                scenario["seen"] = True
                if distance <= 6:
                    bench.cover.hit("first_key", f"{scenario['kind']}_d{distance}")

    bench.key_hooks.append(first_key)

    async def inject_and_hit(row, bank, kind, spot, mode="hit"):
        positions = flip_positions(bench, kind, spot)
        bench.arm(bank=bank, positions=positions)
        target = bench.cycle + 46 + rng.randrange(4)
        position = target - mm.STAGE_LOOP
        bench.plan[position] = [None] * bench.lanes
        scenario.clear()
        scenario.update(row=row, kind=kind, position=None, seen=False)
        first = position + rng.randrange(1, 7)
        rate_class = rng.randrange(1, 16)
        # keys only in the lane that does not read the faulty bank leave it in place
        lanes = list(range(bench.lanes))
        if mode == "other_lane":
            lanes = [1 - bank % 2]
        cursor = first
        if mode == "hit" and bench.lanes > 1 and rng.random() < 0.3:
            beat = [mm.Key(bench.rule_for(row), bench.length(), rate_class, True) for _ in range(2)]
            merge_plan(bench, first, beat)
        elif mode != "quiet":
            merge_plan(bench, first, planned_key(bench, row, rng.choice(lanes), rate_class))
        count = rng.randrange(2, 7) if mode != "quiet" else 0
        for step in range(count):
            cursor += rng.choice([1, 1, 2, 3, 5, 6, 7, 9, 14])
            if rng.random() < 0.3 and bench.lanes > 1 and mode == "hit":
                beat = [mm.Key(bench.rule_for(row), bench.length(), rate_class, rng.random() < 0.9)
                        for _ in range(bench.lanes)]
            elif mode == "other_lane" and step == count - 1:
                # at last a key in the lane that reads the faulty bank, after the other
                # writer has left it the older row
                cursor += 6
                beat = planned_key(bench, row, bank % 2, rate_class)
            else:
                beat = planned_key(
                    bench, row, rng.choice(lanes),
                    rate_class if rng.random() < 0.8 else rng.randrange(1, 16),
                    metered=rng.random() < 0.9,
                )
            merge_plan(bench, cursor, beat)
        op = rng.choice([mm.WRITE, mm.RESET])
        new_row = bench.safe_row(rate_class, target) if op == mm.WRITE else None
        if rng.random() < 0.2:
            # a read never takes the armed injection
            await bench.command(mm.READ, rng.choice([r for r in pool if r != row]))
            bench.cover.hit("outcome", "read_kept_arm")
        command = bench.issue(op, row, new_row, delay=target - latency - bench.cycle)
        while command.executed is None:
            await bench.step()
        scenario["position"] = command.executed - mm.STAGE_LOOP
        if command.injection is None:
            bench.error(f"write to row {row} executed in {command.executed} took no injection")
        while bench.cycle < cursor + 50:
            await bench.step()
        return command

    async def sweep_phase():
        for kind, row in zip(kinds, rng.sample(pool, len(kinds))):
            await inject_and_hit(row, rng.randrange(bench.banks), kind, rng.choice(spots), "quiet")
        bench.traffic = None
        await bench.idle_until_quiet()
        bench.sweep_reports_allowed = True
        bench.set_sweep(True)
        await bench.sweep_passes(2)
        bench.set_sweep(False)
        await bench.run(20)
        bench.sweep_reports_allowed = False
        left = {key: kind for key, kind in bench.model.residual_errors().items()
                if key[1] not in bench.model.unknown}
        if left:
            bench.error(f"errors left after two sweep passes: {left}")
        for row in pool:
            await bench.command(mm.READ, row)
        bench.traffic = background

    rounds = 0
    while rounds < 60 or (bench.cover.empty() and rounds < 200):
        rounds += 1
        row = rng.choice(pool)
        bank = rng.randrange(bench.banks)
        kind = rng.choice(kinds)
        spot = rng.choice(spots)
        modes = ["hit", "hit", "hit", "quiet"] + (["other_lane"] if bench.lanes > 1 else [])
        mode = rng.choice(modes)
        await inject_and_hit(row, bank, kind, spot, mode)
        if rng.random() < (0.5 if mode == "quiet" else 0.2):
            await bench.command(mm.READ, row)
        if rounds % 10 == 0:
            # an armed injection for a memory that is not a meter bank stays armed
            bench.arm(mem_id=rng.choice([0x40, 0x05, mm.MEM_ID_METER + bench.banks]), positions=[3])
            await bench.command(mm.WRITE, rng.choice(pool), bench.safe_row())
            await bench.run(6)
            if bench.inj is not None:
                bench.cover.hit("outcome", "other_memory")
            bench.inj = None
        if bench.lanes > 1 and rounds % 12 == 6:
            await two_failures(bench, pool, latency)
        if rounds % 2 == 1:
            await command_after_failure(bench, pool, latency, combos)
        if rounds % 15 == 0:
            await sweep_phase()
    await sweep_phase()
    await bench.idle_until_quiet()
    bench.finish()


def after_failure_bins(bench):
    """Command ops and their distances after a failing key. At two lanes the repair
    goes first into the free cycle after the failing key's window, so no command
    executes one or five cycles after it."""
    gaps = range(1, 9) if bench.lanes == 1 else (2, 3, 4, 6, 7, 8)
    return [(op, gap) for op in range(3) for gap in gaps]


async def command_after_failure(bench, pool, latency, combos):
    """A key fails on a double error and a command on its row executes one to eight
    cycles after it, ahead of or behind the repair; later keys see the command's row."""
    rng = bench.rng
    row = rng.choice(pool)
    lane = rng.randrange(bench.lanes)
    bank = 2 * rng.randrange(bench.lanes) + lane if bench.lanes > 1 else 0
    bench.arm(bank=bank, positions=flip_positions(bench, "double", "data"))
    rate_class = rng.randrange(1, 16)
    await bench.command(mm.WRITE, row, bench.safe_row(rate_class))
    saved = bench.traffic
    bench.traffic = None
    await bench.run(8)
    if not combos:
        combos.extend(rng.sample(after_failure_bins(bench), len(after_failure_bins(bench))))
    op, gap = combos.pop()
    failing = bench.cycle + 4
    while not bench.slot_free(failing):
        failing += 1
    target = failing + mm.STAGE_LOOP + gap
    bench.plan[failing] = planned_key(bench, row, lane, rate_class)
    # keys on other rows keep the cycles up to the command busy, then keys on the row
    others = [r for r in pool if r != row]
    for accepted in range(failing + 1, target - mm.STAGE_LOOP):
        bench.plan[accepted] = planned_key(bench, rng.choice(others), rng.randrange(bench.lanes), rate_class)
    bench.plan[target - mm.STAGE_LOOP] = [None] * bench.lanes
    repair_gap = None
    if bench.lanes > 1:
        # the repair takes a free cycle before the command's
        repair_gap = rng.randrange(max(1, gap - 3), gap)
        bench.plan[failing + repair_gap] = [None] * bench.lanes
    for accepted in range(target - mm.STAGE_LOOP + 1, target - mm.STAGE_LOOP + 12):
        if rng.random() < 0.6:
            bench.plan[accepted] = planned_key(bench, row, rng.randrange(bench.lanes), rate_class)
    new_row = bench.safe_row(rate_class, target) if op == mm.WRITE else None
    command = bench.issue(op, row, new_row, delay=max(0, target - latency - bench.cycle))
    while command.executed is None:
        await bench.step()
    await bench.run(2)
    failed = bench.responses.get((failing, lane), (0, 0, 0))[2]
    gap = command.executed - failing - mm.STAGE_LOOP
    if failed and 1 <= gap <= 8:
        bench.cover.hit("after_failure", f"{mm.OPS[op]}_{gap}")
    await bench.run(60)
    bench.traffic = saved


async def two_failures(bench, pool, latency):
    """Two uncorrectable reads one cycle apart: the second finds the repair entry busy."""
    rng = bench.rng
    first, second = rng.sample(pool, 2)
    lanes = [rng.randrange(2), rng.randrange(2)]
    for row, lane in zip((first, second), lanes):
        bench.arm(bank=2 * rng.randrange(2) + lane, positions=flip_positions(bench, "double", "data"))
        await bench.command(mm.WRITE, row, bench.safe_row(rng.randrange(1, 16)))
        await bench.run(8)
    start = bench.cycle + 6
    while not (bench.slot_free(start) and bench.slot_free(start + 1)):
        start += 1
    saved = bench.traffic
    bench.traffic = None
    for offset, (row, lane) in enumerate(zip((first, second), lanes)):
        bench.plan[start + offset] = planned_key(bench, row, lane, rng.randrange(1, 16))
    await bench.run(60)
    for row in (first, second):
        await bench.command(mm.RESET, row)
    bench.traffic = saved


@cocotb.test()
async def rebase(dut):
    """Rows written lagging their clocks by commands: the sweep moves exactly the finish
    values in the lag band up to their clocks and keeps the rest of the row, and keys
    meanwhile see the same colors."""
    bench = await start(dut, "rebase", 5, sweep=False)
    rng = bench.rng
    bench.cover.declare(
        "rebase",
        ["peak_in_band", "commit_in_band", "at_quarter_kept", "at_half_kept", "below_half_rebased",
         "class0_kept", "other_class_clock", "moving_rebased", "moving_kept", "hit_during_sweep",
         "lead_and_lag", "lag_and_debt", "debt_key"],
    )

    # classes 1 to 7 run for a while and then stop, so their clocks hold still, and
    # one class keeps its peak clock running with its committed clock stopped
    profiles = [mm.Profile()] + [bench.random_profile("loose") for _ in range(1, 16)]
    await apply(bench, profiles)
    await bench.run(300)
    still = list(profiles)
    for k in range(1, 8):
        still[k] = mm.Profile(0, 0, profiles[k].peak_burst, profiles[k].commit_burst, False)
    debt_class = rng.randrange(8, 16)
    debt_profile = mm.Profile(
        profiles[debt_class].peak_rate, 0, profiles[debt_class].peak_burst,
        profiles[debt_class].commit_burst, False,
    )
    still[debt_class] = debt_profile
    await apply(bench, still)
    await bench.run(60)

    quarter = 1 << 30
    half = 1 << 31
    cases = []
    used = set()

    def add(label, rate_class, peak_lag, commit_lag):
        row = rng.randrange(bench.rules)
        while row in used:
            row = rng.randrange(bench.rules)
        used.add(row)
        peak, commit = bench.settings.clocks(rate_class, bench.cycle)
        value = mm.Row(rate_class, (peak - peak_lag) & mm.MASK, (commit - commit_lag) & mm.MASK)
        cases.append((label, row, value))
        return row

    for k in rng.sample(range(1, 8), 4):
        add("peak_in_band", k, quarter + 1, 0)
        add("commit_in_band", k, 0, quarter + rng.randrange(1, 1 << 20))
        add("at_quarter_kept", k, quarter, quarter)
        add("at_half_kept", k, half, 0)
        add("below_half_rebased", k, half - 1, half - 1)
        add("class0_kept", 0, quarter + 99, quarter + 99)
        add("hit_during_sweep", k, quarter + rng.randrange(1 << 29), 0)
        # a peak bucket in debt beside a committed bucket in the band keeps its debt
        add("lead_and_lag", k, -rng.randrange(1, 1 << 20), quarter + rng.randrange(1, 1 << 20))
    for k in rng.sample(range(8, 16), 3):
        add("moving_rebased", k, quarter + (1 << 28), 0)
        add("moving_kept", k, quarter - (1 << 28), 0)

    # A peak finish in the band beside a committed bucket in debt, with the committed
    # clock stopped. A later frame that a full committed bucket would pass is yellow
    # only while the debt is kept.
    debt_keys = {}
    fits = min(debt_profile.peak_burst, debt_profile.commit_burst, 0xFFFF)
    for _ in range(3):
        length = rng.randrange(1, fits + 1)
        debt = rng.randrange(debt_profile.commit_burst - length + 1, debt_profile.commit_burst + 1)
        row = add("lag_and_debt", debt_class, quarter + rng.randrange(1, 1 << 20), -debt)
        debt_keys[row] = length

    # the lag test must use the clock of the row's own class: rows in the band for
    # their own clock and out of it for another class's, and the reverse
    clocks = {k: bench.settings.clocks(k, bench.cycle) for k in range(1, 8)}
    pairs = [(k, j) for k in clocks for j in clocks if clocks[k][0] > clocks[j][0] + 2]
    for k, j in rng.sample(pairs, min(3, len(pairs))):
        gap = clocks[k][0] - clocks[j][0]
        for own, lag in ((k, quarter + rng.randrange(1, gap)), (j, quarter - rng.randrange(0, gap - 1))):
            row = rng.randrange(bench.rules)
            while row in used:
                row = rng.randrange(bench.rules)
            used.add(row)
            peak = (clocks[own][0] - lag) & mm.MASK
            cases.append(("other_class_clock", row, mm.Row(own, peak, clocks[own][1])))

    for label, row, value in cases:
        await bench.command(mm.WRITE, row, value)
    for label, row, value in cases:
        command = await bench.command(mm.READ, row)
        assert command.result.row == value

    # the sweep runs while keys hit some rows, each first hit passing both buckets
    hit_rows = [row for label, row, _ in cases if label == "hit_during_sweep"]
    touched = set()

    def lengths(row):
        if row in touched:
            return bench.length()
        touched.add(row)
        return rng.randrange(0, 1500)

    small = {}
    for row in hit_rows:
        small[row] = [k for k in range(1, 16) if min(still[k].peak_burst, still[k].commit_burst) >= 1500]
    bench.traffic = Traffic(bench, hit_rows, load=0.05, metered=1.0, classes=small, lengths=lengths)
    sweep_start = bench.cycle
    bench.set_sweep(True)
    await bench.sweep_passes(2)
    bench.set_sweep(False)
    bench.traffic = None
    await bench.idle_until_quiet()
    sweep_end = bench.cycle

    # A step uses the clocks of a key accepted in its place, one loop stage behind
    # the cycle it executes in. Every clock value of that window is a finish value
    # that the sweep may write.
    first = sweep_start - mm.STAGE_LOOP
    window = {}

    def swept_values(k, bucket):
        if (k, bucket) not in window:
            window[(k, bucket)] = {
                bench.settings.clocks(k, cycle)[bucket] for cycle in range(first, sweep_end + 1)
            }
        return window[(k, bucket)]

    for label, row, value in cases:
        if row in touched:
            bench.cover.hit("rebase", label)
            continue
        k = value.rate_class
        start_clocks = bench.settings.clocks(k, first)
        end_clocks = bench.settings.clocks(k, sweep_end)
        before = mm.lag(value, *start_clocks)
        after = mm.lag(value, *end_clocks)
        exact = start_clocks == end_clocks
        if exact:
            bench.model.sweep_rebase(row, *start_clocks)
        else:
            bench.model.unknown.add(row)
        command = await bench.command(mm.READ, row)
        got = command.got
        good = got.rate_class == value.rate_class
        for bucket, (kept, moved) in enumerate(zip((value.peak, value.commit), (got.peak, got.commit))):
            if before[bucket] and after[bucket]:
                good &= moved in swept_values(k, bucket)
            elif before[bucket] or after[bucket]:
                good &= moved == kept or moved in swept_values(k, bucket)
            else:
                good &= moved == kept
        if not good:
            bench.error(
                f"row {row} ({label}) written {value} reads {got} after the sweep, clocks "
                f"{start_clocks} to {end_clocks} in cycles {first} to {sweep_end}"
            )
            continue
        if not exact:
            # any clock value of the window is at or behind every later clock, so a
            # key after the sweep finds the same buckets whichever one was written
            bench.model.sweep_rebase(row, *end_clocks)
            if before == after:
                bench.model.unknown.discard(row)
        bench.cover.hit("rebase", label)
        kind = "rebased" if any(before) else "kept"
        if before == after and label.endswith(("kept", "rebased")) and not label.endswith(kind):
            bench.error(f"row {row} ({label}) lag test gave {kind}")

    # one key of the row's class on each debt row, whose color the model gives
    planned = {}
    cursor = bench.cycle + 8
    for row, length in debt_keys.items():
        if row in bench.model.unknown:
            continue
        while not bench.slot_free(cursor):
            cursor += 1
        lane = rng.randrange(bench.lanes)
        bench.plan[cursor] = planned_key(bench, row, lane, debt_class, length)
        planned[(cursor, lane)] = row
        cursor += rng.randrange(1, 4)
    await bench.idle_until_quiet()
    for (accepted, lane), row in planned.items():
        if (accepted, lane) in bench.responses:
            bench.cover.hit("rebase", "debt_key")
        else:
            bench.error(f"key on debt row {row} accepted {accepted} lane {lane} gave no response")
        await bench.command(mm.READ, row)
    await bench.idle_until_quiet()
    bench.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with keys and a command in flight, a command and an apply in the first
    cycle after it, and every row full again."""
    bench = await start(dut, "reset", 6)
    rng = bench.rng
    bench.cover.declare(
        "after_reset", ["command_waited", "apply_first_ready", "rows_full", "reset_in_init"]
    )
    for round_ in range(3):
        await apply(bench, bench.random_profiles())
        rows = distinct_rows(bench, 4)
        bench.traffic = Traffic(bench, rows, load=0.9)
        for _ in range(rng.randrange(2, 5)):
            await bench.command(rng.choice([mm.WRITE, mm.RESET]), rng.choice(rows), bench.safe_row())
        # an uncorrectable row and a corrected one that the initialization must overwrite
        for row, kind in zip(rows[1:3], ("double", "single")):
            bench.arm(bank=rng.randrange(bench.banks), positions=flip_positions(bench, kind, "data"))
            await bench.command(mm.WRITE, row, bench.safe_row())
        await bench.run(rng.randrange(20, 60))
        bench.issue(mm.WRITE, rows[0], bench.safe_row())
        await bench.run(rng.randrange(0, 3))
        await bench.reset(rng.randrange(1, 4))
        if round_ == 2:
            # again, part way through the initialization
            await bench.run(rng.randrange(10, bench.rules // 2))
            await bench.reset(rng.randrange(1, 4))
            bench.cover.hit("after_reset", "reset_in_init")

        # first cycle after reset
        command = bench.issue(mm.READ, rows[0])
        apply_first = round_ == 1
        if apply_first:
            bench.stage(bench.random_profiles())
            bench.apply_at = bench.cycle + 1
        await bench.wait_init()
        while bench.apply_at is not None:
            await bench.step()
            assert bench.cycle - bench.init_cycle < 200, "apply ready never rose after reset"
        if apply_first and bench.apply_was_first:
            bench.cover.hit("after_reset", "apply_first_ready")
        while command.executed is None:
            await bench.step()
        if command.taken >= bench.init_cycle:
            bench.cover.hit("after_reset", "command_waited")
        full = True
        for row in rows[1:] + [0, bench.rules - 1] + distinct_rows(bench, 8):
            read = await bench.command(mm.READ, row)
            full &= read.got == mm.FULL
        if full:
            bench.cover.hit("after_reset", "rows_full")
        # profiles are zero after reset unless applied: frames above zero are red
        bench.traffic = Traffic(bench, rows, load=0.5)
        await bench.run(200)
    await bench.idle_until_quiet()
    bench.finish()


@cocotb.test()
async def sweep_race(dut):
    """Keys placed around the sweep's visit of their row, which is lagging and holds a
    corrected or an uncorrectable error: the error is reported once, by whichever
    reads first, and the row ends as key order gives it."""
    bench = await start(dut, "sweep_race", 7, sweep=False)
    rng = bench.rng
    kinds = ("single", "double")
    bench.cover.declare("race", [f"{kind}_{first}" for kind in kinds for first in ("key_first", "sweep_first")])
    bench.cover.declare(
        "race_offset", [f"{kind}_{offset:+d}" for kind in ("single", "double") for offset in range(-10, 7)]
    )
    profiles = [mm.Profile()] + [bench.random_profile("loose") for _ in range(1, 16)]
    await apply(bench, profiles)
    bench.sweep_reports_allowed = True
    rules = bench.rules

    # the sweep's pace at idle
    bench.set_sweep(True)
    await bench.sweep_passes(2)
    period = bench.pass_cycles[-1] - bench.pass_cycles[-2]
    pace = period / rules
    dut._log.info(f"idle sweep pass of {period} cycles")

    spacing = 160
    lead = 96
    races = [(row - lead, row) for row in range(lead + 64, rules - 32, spacing)]
    results = {}
    offsets = []
    trials = 0
    while trials < 36 or (bench.cover.empty() and trials < 150):
        # plant behind the sweep, late in a pass: a marker row with a corrected error,
        # and the race row lagging with an error in a bank its key reads
        await bench.sweep_passes(1)
        end = bench.pass_cycles[-1]
        while bench.cycle < end + int(0.9 * period):
            await bench.step()
        trials_now = {}
        for marker, row in races:
            bench.arm(bank=rng.randrange(bench.banks), positions=flip_positions(bench, "single", "data"))
            await bench.command(mm.WRITE, marker, mm.Row(0, rng.getrandbits(32), rng.getrandbits(32)))
            lane = rng.randrange(bench.lanes)
            kind = "single" if (trials + len(trials_now)) // 17 % 2 == 0 else "double"
            # a corrected error sits in the key's own writer bank, so its write cleans it
            writer = lane if kind == "single" else rng.randrange(bench.lanes)
            bank = 2 * writer + lane if bench.lanes > 1 else 0
            bench.arm(bank=bank, positions=flip_positions(bench, kind, rng.choice(["data", "check"])))
            rate_class = rng.randrange(1, 16)
            peak, commit = bench.settings.clocks(rate_class, bench.cycle)
            lagging = mm.Row(rate_class, (peak - (1 << 30) - rng.randrange(1, 1 << 29)) & mm.MASK, commit)
            await bench.command(mm.WRITE, row, lagging)
            for bank_index in range(bench.banks):
                if (bank_index, row) in bench.model.errors:
                    bench.model.errors[(bank_index, row)] = "maybe"
            bench.model.unknown.add(row)
            bench.free_report_rows.add(row)
            trials_now[row] = {"lane": lane, "class": rate_class, "kind": kind, "row": lagging}

        # one key per race row, at an offset from the sweep's visit
        for marker, row in races:
            start_wait = bench.cycle
            while not any(step_row == marker for _, step_row, _ in bench.sweep_steps[-4:]):
                await bench.step()
                assert bench.cycle - start_wait < 2 * period, "marker not swept"
            visit = bench.cycle + round(pace * (row - marker))
            if not offsets:
                offsets.extend(rng.sample(range(-10, 7), 17))
            accepted = visit + offsets.pop() - mm.STAGE_LOOP
            while not bench.slot_free(accepted):
                accepted += 1
            trial = trials_now[row]
            length = rng.randrange(0, 1500)
            trial.update(accepted=accepted, offset=accepted + mm.STAGE_LOOP - visit, length=length)
            bench.plan[accepted] = planned_key(bench, row, trial["lane"], trial["class"], length)
            trials += 1
        await bench.run(lead * 2)

        for marker, row in races:
            check_race(bench, row, trials_now[row], results)
            await bench.command(mm.READ, row)
    dut._log.info(f"race outcomes by offset: {sorted(results.items())}")
    bench.set_sweep(False)
    await bench.idle_until_quiet()
    bench.finish()


def check_race(bench, row, trial, results):
    """One report, from the key or the sweep, and the row the order of the two gives."""
    accepted, lane = trial["accepted"], trial["lane"]
    reports = [r for r in bench.report_log if r[2] == row and r[0] > accepted - 60]
    key_reports = [r for r in reports if not r[4]]
    sweep_reports = [r for r in reports if r[4]]
    kind = trial["kind"]
    text = f"{kind} error on row {row}, key accepted {accepted} lane {lane} offset {trial['offset']:+d}"
    if len(reports) != 1:
        bench.error(f"{text}: {len(reports)} reports {reports}")
    response = bench.responses.get((accepted, lane))
    if response is None:
        bench.error(f"{text}: the key gave no response")
        return
    first = "key_first" if key_reports else "sweep_first"
    failed = bool(response[2])
    if failed != (kind == "double" and first == "key_first"):
        bench.error(f"{text}: key uncorrectable {int(failed)} with reports {reports}")
    if reports and reports[0][3] != (kind == "double"):
        bench.error(f"{text}: report {reports[0]}")
    bench.cover.hit("race", f"{kind}_{first}")
    bench.cover.hit("race_offset", f"{kind}_{trial['offset']:+d}")
    results.setdefault(trial["offset"], set()).add(f"{kind}_{first}")

    # a failed key leaves a full row; otherwise the key finds its row lagging or with
    # the peak finish re-based by the sweep, which pass alike
    profile = bench.settings.profile(trial["class"], accepted)
    peak, commit = bench.settings.clocks(trial["class"], accepted)
    if failed:
        expected = mm.FULL
    else:
        color, expected = mm.apply_key(trial["row"], trial["class"], trial["length"], peak, commit, profile)
        if response[0] != color:
            bench.error(f"{text}: color {response[0]}, expected {color}")
    bench.model.unknown.discard(row)
    bench.free_report_rows.discard(row)
    bench.model.rows[row] = expected
    bench.model.clean_all(row)


@cocotb.test()
async def arithmetic(dut):
    """Rows written by commands at the edges of the modulo compares, hit by one key each:
    frames at and past the burst on lagging and leading rows, and the largest lag."""
    bench = await start(dut, "arithmetic", 8, sweep=False)
    rng = bench.rng
    edges = ["lag_max", "lag_quarter", "lag_one", "equal", "lead_one", "lead_exact", "lead_over",
             "lead_half_less", "lead_half"]
    bench.cover.declare("edge", [f"{edge}_{fit}" for edge in edges for fit in ("fits", "over")])
    profiles = [mm.Profile()]
    for k in range(1, 16):
        burst = rng.choice([0, 1, 1518, 9000, 1 << 24, (1 << 25) - 1])
        profiles.append(mm.Profile(rng.getrandbits(31), rng.getrandbits(31), burst,
                                   rng.choice([0, burst, burst // 2]), rng.random() < 0.5))
    await apply(bench, profiles)
    rows = distinct_rows(bench, 24)
    quarter = 1 << 30
    for round_ in range(20):
        planned = []
        for row in rows:
            k = rng.randrange(1, 16)
            burst = profiles[k].peak_burst
            fit = rng.choice(["fits", "over"])
            if burst >= 0xFFFF:
                fit = "fits"
            if fit == "fits":
                length = rng.randrange(0, min(burst, 0xFFFF) + 1)
            else:
                length = rng.randrange(burst + 1, 0x10000)
            if rng.random() < 0.5:
                length = min(burst, 0xFFFF) if fit == "fits" else burst + 1
            edge = rng.choice(edges)
            delta = {
                "lag_max": -(quarter + (1 << 26) + (1 << 25)), "lag_quarter": -quarter, "lag_one": -1,
                "equal": 0, "lead_one": 1, "lead_exact": burst - length, "lead_over": burst - length + 1,
                "lead_half_less": (1 << 31) - 1, "lead_half": 1 << 31,
            }[edge]
            planned.append((row, k, length, edge, fit, delta))
        # the keys are planned first, so their clocks are known when their rows are written
        first = bench.cycle + 60 + 12 * len(rows)
        cursor = first
        keys = []
        for row, k, length, edge, fit, delta in planned:
            while not bench.slot_free(cursor):
                cursor += 1
            keys.append((cursor, row, k, length, edge, fit, delta))
            bench.plan[cursor] = planned_key(bench, row, rng.randrange(bench.lanes), k, length)
            cursor += rng.randrange(1, 4)
        for accepted, row, k, length, edge, fit, delta in keys:
            peak, commit = bench.settings.clocks(k, accepted)
            commit_delta = rng.choice([0, delta, -1])
            value = mm.Row(k, (peak + delta) & mm.MASK, (commit + commit_delta) & mm.MASK)
            await bench.command(mm.WRITE, row, value)
            bench.cover.hit("edge", f"{edge}_{fit}")
        assert bench.cycle < first - 8, "rows written too late"
        while bench.cycle < cursor + 45:
            await bench.step()
    await bench.idle_until_quiet()
    bench.finish()



@cocotb.test()
async def repair_window(dut):
    """A double error read by a key, alone or as lane 0 of a pair on its row, with keys
    on other rows in chosen cycles after it and one more key on the row six to nine
    cycles after it: that key takes the row the failure left, by forwarding or from the
    repaired banks, and the error is reported once."""
    bench = await start(dut, "repair_window", 9, sweep=False)
    rng = bench.rng
    kinds = ["alone", "pair"] if bench.lanes > 1 else ["alone"]
    follows = ["lane0", "lane1", "pair"] if bench.lanes > 1 else ["lane0"]
    bench.cover.declare(
        "repair_window", [f"{kind}_{follow}_d{d}" for kind in kinds for follow in follows for d in range(6, 10)]
    )
    bench.cover.declare("repair_middle", [f"{kind}_m{m}" for kind in kinds for m in range(1, 6)])
    latency = await command_latency(bench)
    profiles = [mm.Profile()] + [bench.random_profile("tight") for _ in range(1, 16)]
    await apply(bench, profiles)
    pool = distinct_rows(bench, 8)
    # a key on the row inside the failing key's window, whose update must outlive the repair
    bases = [(kind, follow, d, busy) for kind in kinds for follow in follows for d in range(6, 10)
             for busy in ((), (5,), (4, 5), (1, 2, 3, 4, 5), (2,))]
    cases = [base + (middle,) for number, base in enumerate(bases) for middle in (None, 1 + number % 5)]
    rng.shuffle(cases)
    for kind, follow, distance, busy, middle in cases:
        row = rng.choice(pool)
        others = [r for r in pool if r != row]
        rate_class = rng.randrange(1, 16)
        bench.arm(bank=0, positions=flip_positions(bench, "double", rng.choice(["data", "check"])))
        target = bench.cycle + 50
        position = target - mm.STAGE_LOOP
        failing = position + 9
        # the planned keys clear of the idle slot
        needed = [0, distance] + [d for d in busy if d < distance] + ([middle] if middle else [])
        while not all(bench.slot_free(failing + d) for d in needed):
            target += 1
            position += 1
            failing += 1
        bench.plan[position] = [None] * bench.lanes
        # lane 1 of a failing pair empties the peak bucket of the row the failure left,
        # so a key after it that found a full row instead would not be red
        burst = min(profiles[rate_class].peak_burst, 0xFFFF)
        if kind == "pair":
            bench.plan[failing] = [
                mm.Key(bench.rule_for(row), bench.length(), rate_class, True),
                mm.Key(bench.rule_for(row), burst, rate_class, True),
            ]
        else:
            bench.plan[failing] = planned_key(bench, row, 0, rate_class)
        for d in busy:
            if d < distance and d != middle:
                bench.plan[failing + d] = planned_key(
                    bench, rng.choice(others), rng.randrange(bench.lanes), rate_class, metered=rng.random() < 0.7
                )
        if middle:
            bench.plan[failing + middle] = planned_key(bench, row, rng.randrange(bench.lanes), rate_class, burst)
        if follow == "pair":
            beat = [mm.Key(bench.rule_for(row), 1500, rate_class, True) for _ in range(2)]
        else:
            beat = planned_key(bench, row, 0 if follow == "lane0" else 1, rate_class, 1500)
        bench.plan[failing + distance] = beat
        bench.context = (
            f" [failing {kind} accepted {failing}, middle {middle}, busy {busy}, {follow} at {distance}]"
        )
        command = bench.issue(rng.choice([mm.WRITE, mm.RESET]), row, bench.safe_row(rate_class, target),
                              delay=target - latency - bench.cycle)
        while command.executed is None:
            await bench.step()
        await bench.run(80)
        bench.context = ""
        if bench.responses.get((failing, 0), (0, 0, 0))[2]:
            bench.cover.hit("repair_window", f"{kind}_{follow}_d{distance}")
            if middle:
                bench.cover.hit("repair_middle", f"{kind}_m{middle}")
    await bench.idle_until_quiet()
    bench.finish()
