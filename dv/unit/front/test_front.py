import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from front_model import (
    ACTION_DATA_W,
    ACTION_WORDS,
    ADMIT_SLOTS,
    CREDIT_LIMIT,
    IDLE_SLOT,
    LATENCY,
    MEM_ID_ACTION,
    FrontModel,
    Result,
    pack_key,
)
from mem_bank import CORRECTED, FREED, LANDED, MEM_IDS, UNCORRECTABLE, pack_command

CLOCK_PS = 2354
MAX_PROFILES = 64

# cycle offsets after the key handshake
REPORT_DELAY = 37
EVENT_DELAY = 37

# maintenance bus to the action memory's slot and its status back
MNT_CMD_DELAY = 2
MNT_STATUS_DELAY = 2

PULSE_INPUTS = {
    "i_desc_write_valid": 0,
    "i_default_write_valid": 0,
    "i_fail_write_valid": 0,
    "i_point_valid": 0,
    "i_apply_valid": 0,
    "i_mnt_cmd": 0,
}

HELD_INPUTS = {
    "i_rst_n": 0,
    "i_init_hold": 0,
    "i_key_tvalid": 0,
    "i_key_tdata": 0,
    "i_res_tready": 1,
    "i_desc_write_profile": 0,
    "i_desc_write_tree": 0,
    "i_desc_write_desc_valid": 0,
    "i_desc_write_address": 0,
    "i_desc_write_region": 0,
    "i_default_write_profile": 0,
    "i_default_write_action": 0,
    "i_default_select": 0,
    "i_fail_write_action": 0,
    "i_point_profile": 0,
    "i_point_mask": 0,
    "i_point_epoch": 0,
    "i_apply_profile": 0,
    "i_apply_mask": 0,
    "i_apply_epoch": 0,
    "i_query_profile": 0,
}


class FrontBench:
    """Drives the front end once a cycle on the falling edge and checks every
    output against the model before the next rising edge."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.profiles = int(dut.PROFILES.value)
        self.trees = int(dut.TREES.value)
        self.rules = int(dut.RULES.value)
        self.model = FrontModel(self.profiles, self.trees, self.rules)
        self.held = dict(HELD_INPUTS)
        self.pulses = {}
        self.keys = deque()
        self.ready_pattern = lambda cycle: 1
        self.cycle = 0
        self.errors = []
        self.seen = Counter()
        self.accepts_at = {}
        self.reset_state()
        for name, value in {**HELD_INPUTS, **PULSE_INPUTS}.items():
            getattr(dut, name).value = value
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps").start(start_high=False))

    def reset_state(self):
        self.model.reset()
        self.slot_base = None
        self.credit = 0
        self.expected = deque()
        self.in_flight = deque()
        self.last_pop = -1
        self.pending_reports = {}
        self.pending_events = {}
        self.pending_status = {}

    def error(self, text):
        if len(self.errors) < 20:
            cocotb.log.error(f"cycle {self.cycle}: {text}")
        self.errors.append(text)

    def check(self, condition, text):
        if not condition:
            self.error(text)

    # scheduling of control pulses, applied to the model in the cycle they are driven
    def schedule(self, cycle, inputs, action=None):
        entry = self.pulses.setdefault(cycle, [])
        entry.append((inputs, action))

    def desc_write(self, cycle, profile, tree, valid, address, region=0):
        self.schedule(
            cycle,
            {
                "i_desc_write_valid": 1,
                "i_desc_write_profile": profile,
                "i_desc_write_tree": tree,
                "i_desc_write_desc_valid": valid,
                "i_desc_write_address": address,
                "i_desc_write_region": region,
            },
            lambda: self.model.desc_write(profile, tree, valid, address),
        )

    def default_write(self, cycle, profile, action):
        self.schedule(
            cycle,
            {
                "i_default_write_valid": 1,
                "i_default_write_profile": profile,
                "i_default_write_action": action,
            },
            lambda: self.model.default_write(profile, action),
        )

    def fail_write(self, cycle, action):
        self.schedule(
            cycle,
            {"i_fail_write_valid": 1, "i_fail_write_action": action},
            lambda: self.model.fail_write(action),
        )

    def commit(self, cycle, profile, mask, epoch):
        self.schedule(
            cycle,
            {
                "i_point_valid": 1,
                "i_point_profile": profile,
                "i_point_mask": mask,
                "i_point_epoch": epoch,
            },
            lambda: self.model.commit_point(profile, mask, epoch),
        )
        self.schedule(
            cycle + 1,
            {
                "i_apply_valid": 1,
                "i_apply_profile": profile,
                "i_apply_mask": mask,
                "i_apply_epoch": epoch,
            },
        )

    async def tick(self, **held):
        """One clock cycle: drive, settle, check."""
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        cycle = self.cycle
        self.held.update(held)
        drive = dict(PULSE_INPUTS)
        actions = []
        for inputs, action in self.pulses.pop(cycle, []):
            drive.update(inputs)
            if action is not None:
                actions.append(action)
        if self.keys:
            self.held["i_key_tvalid"] = 1
            self.held["i_key_tdata"] = self.keys[0]
        else:
            self.held["i_key_tvalid"] = 0
        self.held["i_res_tready"] = self.ready_pattern(cycle)
        for name, value in {**self.held, **drive}.items():
            getattr(self.dut, name).value = value
        await ReadOnly()
        self.observe(actions)

    async def ticks(self, count, **held):
        for _ in range(count):
            await self.tick(**held)

    def observe(self, actions):
        dut = self.dut
        cycle = self.cycle
        in_reset = self.held["i_rst_n"] == 0
        tready = int(dut.o_key_tready.value)
        tvalid = self.held["i_key_tvalid"]

        if in_reset:
            self.check(tready == 0, "key port ready in reset")
            self.reset_state()
            return

        if self.slot_base is None:
            self.slot_base = cycle

        # register reads see the state before this cycle's writes
        self.check_register_reads()

        for action in actions:
            action()

        # admission
        slot = (cycle - self.slot_base) % ADMIT_SLOTS
        init_done = int(dut.o_mem_init_done.value) and not self.held["i_init_hold"]
        expect_ready = int(bool(init_done) and slot != IDLE_SLOT and self.credit <= CREDIT_LIMIT)
        self.check(
            tready == expect_ready,
            f"key ready {tready}, expected {expect_ready} (slot {slot}, credit {self.credit})",
        )
        if not init_done:
            self.seen["closed_init"] += 1
        if slot == IDLE_SLOT and init_done:
            self.seen["idle_slot"] += 1
        if self.credit > CREDIT_LIMIT:
            self.seen["credit_full"] += 1

        if tvalid and tready:
            tdata = self.keys.popleft()
            outcome = self.model.classify(cycle, tdata)
            self.expected.append(outcome)
            self.in_flight.append(outcome)
            self.credit += 1
            self.accepts_at[cycle] = outcome
            self.seen[outcome.kind] += 1
            for tie in outcome.ties:
                self.seen[f"{tie}_tie"] += 1
            if outcome.report is not None:
                self.pending_reports[cycle + REPORT_DELAY] = outcome
            self.pending_events[cycle + EVENT_DELAY] = outcome

        self.check_result_port()
        self.check_drain()
        self.check_reports()
        self.check_events()
        self.check_status()

    def check_register_reads(self):
        dut = self.dut
        root = self.model.root
        self.check(
            int(dut.o_fail_action.value) == root.fail,
            f"fail action reads {int(dut.o_fail_action.value):#x}, expected {root.fail:#x}",
        )
        select = self.held["i_default_select"]
        staged = root.staged[select] if select < self.profiles else None
        if staged is not None:
            self.check(
                int(dut.o_default_staged.value) == staged,
                f"staged default of profile {select} reads "
                f"{int(dut.o_default_staged.value):#x}, expected {staged:#x}",
            )
        profile = self.held["i_query_profile"]
        if profile < self.profiles:
            armed = shadow = active = 0
            for tree in range(self.trees):
                armed |= root.armed[profile, tree] << tree
                shadow |= root.shadow(profile, tree)[0] << tree
                active |= root.visible(profile, tree)[0] << tree
            got = (
                int(dut.o_query_armed.value),
                int(dut.o_query_shadow_valid.value),
                int(dut.o_query_active_valid.value),
            )
            self.check(
                got == (armed, shadow, active),
                f"query of profile {profile}: armed, shadow, active {got}, "
                f"expected {(armed, shadow, active)}",
            )

    def check_result_port(self):
        dut = self.dut
        cycle = self.cycle
        tvalid = int(dut.o_res_tvalid.value)
        tready = self.held["i_res_tready"]
        if not self.expected:
            self.check(tvalid == 0, "result offered with no key outstanding")
            return
        head = self.expected[0]
        due = max(head.accept + LATENCY, self.last_pop + 1)
        if cycle < due:
            self.check(tvalid == 0, f"result of key from cycle {head.accept} offered early")
            return
        if not tvalid:
            self.error(f"result of key from cycle {head.accept} missing, due in cycle {due}")
            self.expected.popleft()
            return
        got = Result.unpack(int(dut.o_res_tdata.value))
        self.check(
            got == head.result,
            f"key from cycle {head.accept}: result {got}, expected {head.result}",
        )
        if tready:
            if cycle == head.accept + LATENCY:
                self.seen["exact_latency"] += 1
            self.expected.popleft()
            self.last_pop = cycle
            self.credit -= 1

    def check_drain(self):
        dut = self.dut
        cycle = self.cycle
        while self.in_flight and cycle - self.in_flight[0].accept > 34:
            self.in_flight.popleft()
        holders = [o for o in self.in_flight if 3 <= cycle - o.accept <= 34]
        busy = int(dut.o_drain_busy.value)
        self.check(busy == int(bool(holders)), f"drain busy {busy}, keys {len(holders)}")
        if holders and busy:
            oldest = int(dut.o_drain_oldest.value)
            self.check(
                oldest == holders[0].epoch,
                f"oldest epoch {oldest}, expected {holders[0].epoch}",
            )
        sampled = [o for o in self.in_flight if cycle - o.accept == 2]
        if sampled:
            self.check(
                int(dut.o_drain_root_epoch.value) == sampled[0].epoch,
                f"root epoch {int(dut.o_drain_root_epoch.value)} in the sample of a key "
                f"with epoch {sampled[0].epoch}",
            )

    def check_reports(self):
        dut = self.dut
        outcome = self.pending_reports.pop(self.cycle, None)
        valid = int(dut.o_report_valid.value)
        if outcome is None:
            self.check(valid == 0, "action memory report without an error")
            return
        row, uncorrectable = outcome.report
        got = (
            valid,
            int(dut.o_report_uncorrectable.value),
            int(dut.o_report_row.value),
            int(dut.o_report_mem_id.value),
        )
        self.check(
            got == (1, uncorrectable, row, MEM_ID_ACTION),
            f"report {got}, expected {(1, uncorrectable, row, MEM_ID_ACTION)}",
        )
        self.seen["report"] += 1

    def check_status(self):
        got = int(self.dut.o_mnt_status.value)
        want = self.pending_status.pop(self.cycle, 0)
        self.check(got == want, f"action memory status {got:04b}, expected {want:04b}")
        for name, bit in (("landed", LANDED), ("scrub_freed", FREED)):
            if got & want & bit:
                self.seen[name] += 1

    def check_events(self):
        dut = self.dut
        outcome = self.pending_events.pop(self.cycle, None)
        got = tuple(
            int(getattr(dut, f"o_events_{name}").value)
            for name in ("result", "hit", "spill_hit", "miss", "uncorrectable", "bad_key")
        )
        stats = (int(dut.o_stats_valid.value),)
        if outcome is None:
            self.check(got == (0,) * 6, f"events {got} without a result")
            self.check(stats == (0,), "statistics event without a result")
            return
        kind = outcome.kind
        expect = (
            1,
            int(kind in ("tree_hit", "spill_hit")),
            int(kind == "spill_hit"),
            int(kind == "miss"),
            int(kind == "uncorrectable"),
            int(kind == "bad_key"),
        )
        self.check(got == expect, f"events {got}, expected {expect}")
        if outcome.result.hit:
            stats = (
                int(dut.o_stats_valid.value),
                int(dut.o_stats_rule_id.value),
                int(dut.o_stats_frame_length.value),
            )
            expect_stats = (1, outcome.result.rule_id, outcome.frame_length)
            self.check(stats == expect_stats, f"statistics {stats}, expected {expect_stats}")
        else:
            self.check(stats == (0,), "statistics event for a result without a hit")

    # sequences
    async def reset(self, cycles=4):
        await self.ticks(cycles, i_rst_n=0)
        self.held["i_rst_n"] = 1

    async def wait_init(self, limit=4000):
        for _ in range(limit):
            await self.tick()
            if int(self.dut.o_mem_init_done.value):
                return
        raise AssertionError("action memory initialization did not end")

    async def send(self, command):
        """Drives one bus command in the next cycle and returns that cycle."""
        self.schedule(self.cycle + 1, {"i_mnt_cmd": command})
        await self.tick()
        return self.cycle

    async def send_decoy(self, row):
        """A command for another memory, which the action memory must ignore."""
        rng = self.rng
        mem_id = rng.choice([other for other in range(MEM_IDS) if other != MEM_ID_ACTION])
        scrub = rng.random() < 0.3
        data = rng.getrandbits(ACTION_WORDS * ACTION_DATA_W)
        await self.send(pack_command(mem_id, row, data, scrub=scrub))

    async def write_action_rows(self, rows, flips=None):
        """Writes random actions to the given rows through the maintenance bus.
        No key reads the memory meanwhile, so every row is written in its first
        cycle in the image entry."""
        flips = flips or {}
        for row in rows:
            words = [self.rng.getrandbits(ACTION_DATA_W) for _ in range(ACTION_WORDS)]
            packed = 0
            for index, value in enumerate(words):
                packed |= value << (index * ACTION_DATA_W)
            row_flips = flips.get(row, ())
            if self.rng.random() < 0.2:
                await self.send_decoy(row)
            sent = await self.send(pack_command(MEM_ID_ACTION, row, packed, inject=row_flips))
            landed = sent + MNT_CMD_DELAY + 1 + MNT_STATUS_DELAY
            self.pending_status[landed] = LANDED
            while self.cycle < landed:
                await self.tick()
            self.model.ram_write(row, words, row_flips)

    async def scrub_action_row(self, row):
        """A scrub read of one row, and the write-back of a corrected row."""
        sent = await self.send(pack_command(MEM_ID_ACTION, row, 0, scrub=True))
        read = sent + MNT_CMD_DELAY + 1
        outcome = read + 1 + MNT_STATUS_DELAY
        states = [self.model.ram_word(row, word)[1] for word in range(ACTION_WORDS)]
        if "uncorrectable" in states:
            self.pending_status[outcome] = UNCORRECTABLE | FREED
        elif "corrected" in states:
            self.pending_status[outcome] = CORRECTED
            self.pending_status[outcome + 1] = FREED
        else:
            self.pending_status[outcome] = FREED
        while self.cycle <= outcome:
            await self.tick()
        if "uncorrectable" not in states:
            words = [self.model.ram_word(row, word)[0] for word in range(ACTION_WORDS)]
            self.model.ram_write(row, words)

    async def drain(self, limit=2000):
        self.ready_pattern = lambda cycle: 1
        for _ in range(limit):
            if not self.keys and not self.expected and not self.pending_events:
                return
            await self.tick()
        raise AssertionError("results did not drain")

    def finish(self):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


def tree_control(hit, prio, rule_id, action_index, uncorrectable=0):
    return (
        action_index & 0xFFFF
        | (rule_id & 0x7FFF) << 16
        | (prio & 0xFFFF) << 31
        | (hit & 1) << 47
        | (uncorrectable & 1) << 48
    )


def make_key(rng, profile, controls, spill=None, ipv4=0, tag=None):
    """controls: four tree controls; spill: (hit, prio, rule_id) or None."""
    addresses = 0
    for tree, control in enumerate(controls):
        addresses |= control << (64 * tree)
    spill_hit, spill_prio, spill_rule = spill if spill else (0, rng.getrandbits(16), 0)
    return pack_key(
        src_addr=addresses & ((1 << 128) - 1),
        dst_addr=addresses >> 128,
        src_port=spill_prio,
        dst_port=spill_rule,
        protocol=rng.getrandbits(8),
        vlan=rng.getrandbits(12),
        dscp=rng.getrandbits(6),
        tcp_flags=(rng.getrandbits(7) << 1) | spill_hit,
        ingress_port=rng.getrandbits(8),
        frame_length=rng.getrandbits(16),
        profile=profile,
        tag=rng.getrandbits(16) if tag is None else tag,
        ipv4=ipv4,
        reserved=rng.getrandbits(15),
    )


def random_key(rng, profiles, rows, tie_heavy=False, bad_rate=0.05, error_rate=0.03):
    """A key with random tree and spill answers; rows bounds the action rows used."""
    prios = [1, 2, 3] if tie_heavy else list(range(0, 1 << 16, 997))
    rule_ids = [5, 6, 7] if tie_heavy else list(range(0, 1 << 15, 331))
    controls = []
    for _ in range(4):
        controls.append(
            tree_control(
                hit=int(rng.random() < 0.5),
                prio=rng.choice(prios),
                rule_id=rng.choice(rule_ids),
                action_index=rng.randrange(rows * ACTION_WORDS),
                uncorrectable=int(rng.random() < error_rate),
            )
        )
    spill = (int(rng.random() < 0.4), rng.choice(prios), rng.choice(rule_ids))
    if profiles < MAX_PROFILES and rng.random() < bad_rate:
        profile = rng.randrange(profiles, MAX_PROFILES)
    else:
        profile = rng.randrange(profiles)
    return make_key(rng, profile, controls, spill, ipv4=int(rng.random() < 0.2))


async def start(dut, seed):
    bench = FrontBench(dut, seed)
    await bench.reset()
    return bench


async def setup_rows(bench, rows, flips=None):
    await bench.wait_init()
    await bench.write_action_rows(range(rows), flips)


@cocotb.test()
async def test_admission(dut):
    """Slot 7, the credit limit under result back-pressure, and the port closed in
    reset and during initialization."""
    bench = FrontBench(dut, 11)
    rng = bench.rng

    # a key waits at the port through reset and initialization; the rows are
    # written while the port is held closed so that no read races a write
    bench.keys.extend(random_key(rng, bench.profiles, 16) for _ in range(4))
    await bench.reset()
    await bench.wait_init()
    bench.held["i_init_hold"] = 1
    await bench.write_action_rows(range(16))
    await bench.ticks(20)
    bench.held["i_init_hold"] = 0
    opened = bench.cycle + 1
    await bench.ticks(2)
    bench.check(
        opened in bench.accepts_at or opened + 1 in bench.accepts_at,
        "no key accepted in the first open cycle",
    )
    await bench.drain()

    # full rate, then the result port stalls long enough to exhaust the credits
    bench.keys.extend(random_key(rng, bench.profiles, 16) for _ in range(900))
    await bench.ticks(200)
    bench.ready_pattern = lambda cycle: 0
    await bench.ticks(120)
    bench.ready_pattern = lambda cycle: 1
    await bench.ticks(150)
    bench.ready_pattern = lambda cycle: int(rng.random() < 0.6)
    await bench.ticks(300)
    bench.ready_pattern = lambda cycle: int(cycle % 50 < 10)
    await bench.ticks(300)
    await bench.drain()

    # reset in mid-traffic with results queued, then a key in the first open cycle
    bench.keys.extend(random_key(rng, bench.profiles, 16) for _ in range(80))
    await bench.ticks(60)
    bench.ready_pattern = lambda cycle: 0
    await bench.ticks(30)
    bench.check(len(bench.expected) > 0, "no result outstanding at the reset")
    bench.keys.clear()
    bench.keys.extend(random_key(rng, bench.profiles, 16) for _ in range(6))
    await bench.reset(3)
    bench.ready_pattern = lambda cycle: 1
    await bench.wait_init()
    opened = bench.cycle
    await bench.ticks(2)
    bench.check(
        opened in bench.accepts_at or opened + 1 in bench.accepts_at,
        "no key accepted in the first cycle after initialization",
    )
    await bench.drain()

    for name in ("closed_init", "idle_slot", "credit_full", "exact_latency"):
        bench.check(bench.seen[name] > 0, f"case not reached: {name}")
    cocotb.log.info(f"admission cases {dict(bench.seen)}")
    bench.finish()


@cocotb.test()
async def test_commit_version(dut):
    """Keys accepted two cycles before, one cycle before, in and one cycle after a
    commit point see old, old, new and new state."""
    bench = await start(dut, 23)
    rng = bench.rng
    rows = 64
    await setup_rows(bench, rows)
    profile = min(3, bench.profiles - 1)
    bench.held["i_query_profile"] = profile
    bench.held["i_default_select"] = profile

    # first version: every tree of the profile
    cycle = bench.cycle + 2
    for tree in range(bench.trees):
        bench.desc_write(cycle + tree, profile, tree, 1, rng.randrange(rows * ACTION_WORDS))
    bench.default_write(cycle + 4, profile, rng.getrandbits(ACTION_DATA_W))
    bench.commit(cycle + 6, profile, (1 << bench.trees) - 1, 1)
    await bench.ticks(12)

    def profile_key():
        controls = [
            tree_control(1, rng.randrange(4), rng.randrange(8), rng.randrange(rows * 4))
            for _ in range(4)
        ]
        for tree in range(4):
            if rng.random() < 0.3:
                controls[tree] &= ~(1 << 47)
        if rng.random() < 0.05:
            controls[rng.randrange(4)] |= 1 << 48
        chosen = profile
        if rng.random() < 0.2:
            chosen = rng.randrange(min(bench.profiles + 4, MAX_PROFILES))
        spill = (int(rng.random() < 0.1), rng.randrange(4), rng.randrange(8))
        return make_key(rng, chosen, controls, spill)

    boundary = Counter()
    for round_index in range(24):
        bench.keys.extend(profile_key() for _ in range(40))
        await bench.ticks(4)

        # shadow writes, then a commit point placed so that T-2 .. T+1 all admit
        mask = rng.randrange(1 << bench.trees)
        start_cycle = bench.cycle + 1
        for tree in range(bench.trees):
            if mask >> tree & 1:
                bench.desc_write(
                    start_cycle + tree,
                    profile,
                    tree,
                    int(rng.random() < 0.85),
                    rng.randrange(rows * ACTION_WORDS),
                )
        if rng.random() < 0.7:
            bench.default_write(start_cycle + 4, profile, rng.getrandbits(ACTION_DATA_W))
        point = start_cycle + 7
        while any(
            (c - bench.slot_base) % ADMIT_SLOTS == IDLE_SLOT for c in range(point - 2, point + 2)
        ):
            point += 1
        bench.commit(point, profile, mask, (round_index + 2) & 0xFF)

        # a fail action write now and then, seen from the cycle it is driven
        if round_index % 3 == 0:
            bench.fail_write(point + 9, rng.getrandbits(ACTION_DATA_W))

        await bench.ticks(point + 12 - bench.cycle)
        for offset in (-2, -1, 0, 1):
            if point + offset in bench.accepts_at:
                boundary[offset] += 1
        await bench.drain()

    # fail action writes under a stream of keys that all carry the fail action:
    # bad keys, or keys with an error on the tree path when every profile is valid
    def failing_key():
        if bench.profiles < MAX_PROFILES:
            return make_key(rng, rng.randrange(bench.profiles, MAX_PROFILES), [0, 0, 0, 0])
        return make_key(rng, profile, [tree_control(0, 0, 0, 0, uncorrectable=1)] * 4)

    fail_boundary = Counter()
    bench.keys.extend(failing_key() for _ in range(200))
    await bench.ticks(4)
    for _ in range(12):
        write = bench.cycle + 5 + rng.randrange(8)
        bench.fail_write(write, rng.getrandbits(ACTION_DATA_W))
        await bench.ticks(write + 2 - bench.cycle)
        for offset in (-1, 0):
            if write + offset in bench.accepts_at:
                fail_boundary[offset] += 1
    await bench.drain()

    for offset in (-2, -1, 0, 1):
        bench.check(boundary[offset] >= 20, f"few keys at commit point {offset:+d}: {boundary}")
    for offset in (-1, 0):
        bench.check(fail_boundary[offset] >= 8, f"few keys at fail write {offset:+d}")
    cocotb.log.info(
        f"commit boundary keys {dict(boundary)}, fail write boundary keys "
        f"{dict(fail_boundary)}, cases {dict(bench.seen)}"
    )
    bench.finish()


@cocotb.test()
async def test_merge_rules(dut):
    """Ties between trees and the spill bank, misses, bad keys and errors on the
    tree path and on the action read, against the model."""
    bench = await start(dut, 37)
    rng = bench.rng
    rows = 32
    code_w = bench.model.code_w

    # row 5: a double error in word 1; row 9: single errors in words 0 and 2
    flips = {5: (code_w + 4, code_w + 17), 9: (3, 2 * code_w + 30)}
    await setup_rows(bench, rows, flips)

    profiles = bench.profiles
    for profile in range(profiles):
        for tree in range(bench.trees):
            bench.desc_write(bench.cycle + 1, profile, tree, 1, 0)
            await bench.tick()
        bench.default_write(bench.cycle + 1, profile, rng.getrandbits(ACTION_DATA_W))
        await bench.tick()
        bench.commit(bench.cycle + 1, profile, (1 << bench.trees) - 1, 0)
        await bench.ticks(3)
    bench.fail_write(bench.cycle + 1, rng.getrandbits(ACTION_DATA_W))
    await bench.ticks(4)

    def tied(prio, rule_id, trees, spill_hit):
        controls = [
            tree_control(int(tree in trees), prio, rule_id, rng.randrange(rows * 4))
            for tree in range(4)
        ]
        return make_key(rng, rng.randrange(profiles), controls, (spill_hit, prio, rule_id))

    keys = []
    # equal (prio, rule_id): the spill bank wins over every tree
    keys += [tied(4, 9, {0, 1, 2, 3}, 1) for _ in range(20)]
    keys += [tied(4, 9, {rng.randrange(4)}, 1) for _ in range(20)]
    # equal among trees: the lowest index wins
    for subset in ({0, 1, 2, 3}, {1, 2, 3}, {2, 3}, {1, 3}, {0, 3}, {2}):
        keys += [tied(7, 3, subset, 0) for _ in range(6)]
    # action reads of the rows with errors
    for row, word in ((5, 1), (5, 0), (5, 3), (9, 0), (9, 1), (9, 2)):
        control = tree_control(1, 0, 1, row * 4 + word)
        keys += [make_key(rng, rng.randrange(profiles), [control, 0, 0, 0]) for _ in range(3)]
    # random, mostly tie-heavy
    keys += [
        random_key(rng, profiles, rows, tie_heavy=rng.random() < 0.7) for _ in range(900)
    ]
    bench.keys.extend(keys)
    bench.ready_pattern = lambda cycle: int(rng.random() < 0.9)
    await bench.drain(limit=4000)

    # scrub reads: row 9 is written back corrected, row 5 keeps its double error
    for row in (9, 5, 0):
        await bench.scrub_action_row(row)
    for row, word in ((5, 1), (9, 0), (9, 2)):
        control = tree_control(1, 0, 1, row * 4 + word)
        for _ in range(2):
            bench.keys.append(make_key(rng, rng.randrange(profiles), [control, 0, 0, 0]))
    await bench.drain()

    cases = ["spill_hit", "tree_hit", "miss", "uncorrectable", "report", "spill_tie"]
    cases += ["landed", "scrub_freed"]
    if profiles < MAX_PROFILES:
        cases.append("bad_key")
    if bench.trees > 1:
        cases.append("tree_tie")
    for name in cases:
        bench.check(bench.seen[name] > 0, f"case not reached: {name}")
    cocotb.log.info(f"merge cases {dict(bench.seen)}")
    bench.finish()
