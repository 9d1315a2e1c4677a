import random
from collections import Counter, deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from front_model import (
    ACTION_DATA_W,
    KEY_KEEP_W,
    RES_KEEP_W,
    ACTION_WORDS,
    ADMIT_SLOTS,
    CREDIT_LIMIT,
    IDLE_SLOT,
    LATENCY,
    MEM_ID_ACTION,
    FrontModel,
    Meter,
    Result,
    Route,
    pack_key,
)
from mem_bank import CORRECTED, FREED, LANDED, MEM_IDS, UNCORRECTABLE, pack_command

CLOCK_PS = 2354
MAX_PROFILES = 64

# cycle offsets after the key handshake
REPORT_DELAY = 37
EVENT_DELAY = 40
METER_REQUEST_DELAY = 34
METER_CLASS_DELAY = 36

# maintenance bus to the action memory's slot and its status back
MNT_CMD_DELAY = 2
MNT_STATUS_DELAY = 2

PULSE_INPUTS = {
    "i_desc_write_valid": 0,
    "i_desc_write_route": 0,
    "i_default_write_valid": 0,
    "i_fail_write_valid": 0,
    "i_route_select_write_valid": 0,
    "i_next_hop_write_valid": 0,
    "i_fail_hop_write_valid": 0,
    "i_point_valid": 0,
    "i_point_route": 0,
    "i_apply_valid": 0,
    "i_apply_route": 0,
    "i_mnt_cmd": 0,
}

ROUTE_SELECT_FIELDS = ("ipv4_table", "ipv4_enable", "ipv6_table", "ipv6_enable")

HELD_INPUTS = {
    "i_rst_n": 0,
    "i_init_hold": 0,
    "i_key_tvalid": 0,
    "i_key_tdata": 0,
    "i_key_tkeep": 0,
    "i_res_tready": 1,
    "i_desc_write_profile": 0,
    "i_desc_write_tree": 0,
    "i_desc_write_desc_valid": 0,
    "i_desc_write_address": 0,
    "i_desc_write_region": 0,
    "i_desc_write_table": 0,
    "i_default_write_profile": 0,
    "i_default_write_action": 0,
    "i_default_select": 0,
    "i_fail_write_action": 0,
    "i_route_select_write_profile": 0,
    "i_route_select_write_ipv4_table": 0,
    "i_route_select_write_ipv4_enable": 0,
    "i_route_select_write_ipv6_table": 0,
    "i_route_select_write_ipv6_enable": 0,
    "i_next_hop_write_profile": 0,
    "i_next_hop_write_next_hop": 0,
    "i_fail_hop_write_next_hop": 0,
    "i_point_table": 0,
    "i_apply_table": 0,
    "i_query_route": 0,
    "i_query_table": 0,
    "i_point_profile": 0,
    "i_point_mask": 0,
    "i_point_epoch": 0,
    "i_apply_profile": 0,
    "i_apply_mask": 0,
    "i_apply_epoch": 0,
    "i_query_profile": 0,
}


FULL = (1 << KEY_KEEP_W) - 1


@dataclass
class Beat:
    """One key beat: (tdata, tkeep) of each lane."""

    lanes: tuple


@dataclass
class BeatOutcome:
    accept: int
    epoch: int
    lanes: list  # an Outcome for each lane that is not empty, else None


class FrontBench:
    """Drives the front end once a cycle on the falling edge and checks every
    output against the model before the next rising edge."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.profiles = int(dut.PROFILES.value)
        self.trees = int(dut.TREES.value)
        self.rules = int(dut.RULES.value)
        self.route_tables = int(dut.ROUTE_TABLES.value)
        self.lanes = int(dut.LANES.value)
        self.model = FrontModel(
            self.profiles, self.trees, self.rules, self.route_tables, self.lanes
        )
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
        self.pending_keys = {}
        self.pending_requests = {}
        self.pending_classes = {}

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

    def route_desc_write(self, cycle, table, valid, address):
        self.schedule(
            cycle,
            {
                "i_desc_write_valid": 1,
                "i_desc_write_route": 1,
                "i_desc_write_table": table,
                "i_desc_write_profile": 0,
                "i_desc_write_tree": 0,
                "i_desc_write_desc_valid": valid,
                "i_desc_write_address": address,
                "i_desc_write_region": 0,
            },
            lambda: self.model.route_desc_write(table, valid, address),
        )

    def route_select_write(self, cycle, profile, select):
        inputs = {"i_route_select_write_valid": 1, "i_route_select_write_profile": profile}
        for name, value in zip(ROUTE_SELECT_FIELDS, select):
            inputs[f"i_route_select_write_{name}"] = value
        self.schedule(cycle, inputs, lambda: self.model.route_select_write(profile, select))

    def next_hop_write(self, cycle, profile, next_hop):
        self.schedule(
            cycle,
            {
                "i_next_hop_write_valid": 1,
                "i_next_hop_write_profile": profile,
                "i_next_hop_write_next_hop": next_hop,
            },
            lambda: self.model.next_hop_write(profile, next_hop),
        )

    def fail_hop_write(self, cycle, next_hop):
        self.schedule(
            cycle,
            {"i_fail_hop_write_valid": 1, "i_fail_hop_write_next_hop": next_hop},
            lambda: self.model.fail_hop_write(next_hop),
        )

    def route_commit(self, cycle, table, epoch):
        """A route commit carries profile 0, an empty mask and its table."""
        fields = {"valid": 1, "route": 1, "profile": 0, "mask": 0, "epoch": epoch, "table": table}
        self.schedule(
            cycle,
            {f"i_point_{name}": value for name, value in fields.items()},
            lambda: self.model.route_commit_point(table, epoch),
        )
        self.schedule(cycle + 1, {f"i_apply_{name}": value for name, value in fields.items()})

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
        self.offered = self.next_beat()
        if self.offered is not None:
            tdata = tkeep = 0
            for lane, (lane_data, lane_keep) in enumerate(self.offered.lanes):
                tdata |= lane_data << (384 * lane)
                tkeep |= lane_keep << (KEY_KEEP_W * lane)
            self.held["i_key_tvalid"] = 1
            self.held["i_key_tdata"] = tdata
            self.held["i_key_tkeep"] = tkeep
        else:
            self.held["i_key_tvalid"] = 0
        self.held["i_res_tready"] = self.ready_pattern(cycle)
        for name, value in {**self.held, **drive}.items():
            getattr(self.dut, name).value = value
        await ReadOnly()
        self.observe(actions)

    def next_beat(self):
        """The beat at the head of the key queue. Plain keys fill the lanes of a
        beat in order, and a Beat is sent as it is."""
        if not self.keys:
            return None
        if isinstance(self.keys[0], Beat):
            return self.keys[0]
        lanes = []
        for key in list(self.keys)[: self.lanes]:
            if isinstance(key, Beat):
                break
            lanes.append((key, FULL))
        lanes += [(0, 0)] * (self.lanes - len(lanes))
        return Beat(tuple(lanes))

    def pop_beat(self):
        if isinstance(self.keys[0], Beat):
            self.keys.popleft()
            return
        for _ in range(sum(1 for _, keep in self.offered.lanes if keep)):
            self.keys.popleft()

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
            beat = self.offered
            self.pop_beat()
            lanes = [
                self.model.classify(cycle, tdata, keep == FULL, lane) if keep else None
                for lane, (tdata, keep) in enumerate(beat.lanes)
            ]
            keys = sum(1 for outcome in lanes if outcome is not None)
            self.pending_keys[cycle + 1] = keys
            self.seen[f"beat_keys_{keys}"] += 1
            for tdata, keep in beat.lanes:
                if keep and keep != FULL:
                    self.seen["mixed_keep"] += 1
            if keys:
                outcome = BeatOutcome(cycle, self.model.root.epoch, lanes)
                self.expected.append(outcome)
                self.in_flight.append(outcome)
                self.credit += 1
                self.accepts_at[cycle] = outcome
                self.pending_events[cycle + EVENT_DELAY] = lanes
                self.pending_requests[cycle + METER_REQUEST_DELAY] = lanes
                self.pending_classes[cycle + METER_CLASS_DELAY] = lanes
                if any(o is not None and o.report is not None for o in lanes):
                    self.pending_reports[cycle + REPORT_DELAY] = lanes
            for lane_outcome in lanes:
                if lane_outcome is None:
                    continue
                self.seen[lane_outcome.kind] += 1
                self.seen[f"route_{lane_outcome.route_kind}"] += 1
                for note in lane_outcome.route_notes:
                    self.seen[note] += 1
                for tie in lane_outcome.ties:
                    self.seen[f"{tie}_tie"] += 1
                if lane_outcome.meter.metered:
                    self.seen[f"color_{lane_outcome.meter.color}"] += 1
                elif lane_outcome.result.hit:
                    self.seen["unmetered_hit"] += 1
        self.check_keys_accepted()

        self.check_result_port()
        self.check_drain()
        self.check_reports()
        self.check_events()
        self.check_meter_ports()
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
        if select < self.profiles:
            got = tuple(
                int(getattr(dut, f"o_route_select_staged_{name}").value)
                for name in ROUTE_SELECT_FIELDS
            ) + (int(dut.o_next_hop_staged.value),)
            want = root.route_staged[select] + (root.hop_staged[select],)
            self.check(got == want, f"staged route select and next hop {got}, expected {want}")
        self.check(
            int(dut.o_fail_next_hop.value) == root.fail_hop,
            f"fail next hop reads {int(dut.o_fail_next_hop.value):#x}, expected {root.fail_hop:#x}",
        )
        profile = self.held["i_query_profile"]
        route_table = self.held["i_query_table"] if self.held["i_query_route"] else None
        if profile < self.profiles and (route_table is None or route_table < self.route_tables):
            armed = shadow = active = 0
            for tree in range(self.trees):
                owner = (profile, tree)
                if route_table is not None and tree == self.trees - 1:
                    owner = ("route", route_table)
                armed |= root.armed[owner] << tree
                shadow |= root.banks[owner][1 - root.select[owner]][0] << tree
                active |= root.banks[owner][root.select[owner]][0] << tree
            got = (
                int(dut.o_query_armed.value),
                int(dut.o_query_shadow_valid.value),
                int(dut.o_query_active_valid.value),
            )
            self.check(
                got == (armed, shadow, active),
                f"query of profile {profile}, table {route_table}: armed, shadow, active {got}, "
                f"expected {(armed, shadow, active)}",
            )
            _, ipv4_enable, _, ipv6_enable = root.route_staged[profile]
            enabled = int(bool(ipv4_enable or ipv6_enable))
            self.check(
                int(dut.o_query_route_enabled.value) == enabled,
                f"query of profile {profile}: route enabled {int(dut.o_query_route_enabled.value)}",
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
        tdata = int(dut.o_res_tdata.value)
        tuser = int(dut.o_res_tuser.value)
        tkeep = int(dut.o_res_tkeep.value)
        for lane, outcome in enumerate(head.lanes):
            lane_tdata = tdata >> (64 * lane) & ((1 << 64) - 1)
            lane_tuser = tuser >> (64 * lane) & ((1 << 64) - 1)
            lane_tkeep = tkeep >> (RES_KEEP_W * lane) & ((1 << RES_KEEP_W) - 1)
            where = f"key from cycle {head.accept}, lane {lane}"
            if outcome is None:
                self.check(
                    (lane_tdata, lane_tuser, lane_tkeep) == (0, 0, 0),
                    f"{where}: empty lane gives {lane_tdata:#x}, {lane_tuser:#x}, {lane_tkeep:#x}",
                )
                continue
            self.check(lane_tkeep == (1 << RES_KEEP_W) - 1, f"{where}: TKEEP {lane_tkeep:#x}")
            got = Result.unpack(lane_tdata)
            self.check(got == outcome.result, f"{where}: result {got}, expected {outcome.result}")
            self.check(lane_tuser >> 35 == 0, f"{where}: TUSER {lane_tuser:#x}")
            route = Route.unpack(lane_tuser)
            self.check(route == outcome.route, f"{where}: route {route}, expected {outcome.route}")
            meter = Meter.unpack(lane_tuser)
            self.check(meter == outcome.meter, f"{where}: meter {meter}, expected {outcome.meter}")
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
        lanes = self.pending_reports.pop(self.cycle, [None] * self.lanes)
        valid = int(dut.o_report_valid.value)
        uncorrectable = int(dut.o_report_uncorrectable.value)
        rows = int(dut.o_report_row.value)
        mem_ids = int(dut.o_report_mem_id.value)
        for lane, outcome in enumerate(lanes):
            lane_valid = valid >> lane & 1
            if outcome is None or outcome.report is None:
                self.check(lane_valid == 0, f"lane {lane}: action memory report without an error")
                continue
            row, lane_uncorrectable = outcome.report
            got = (
                lane_valid,
                uncorrectable >> lane & 1,
                rows >> (16 * lane) & 0xFFFF,
                mem_ids >> (7 * lane) & 0x7F,
            )
            want = (1, lane_uncorrectable, row, MEM_ID_ACTION)
            self.check(got == want, f"lane {lane}: report {got}, expected {want}")
            self.seen["report"] += 1
            self.seen[f"report_lane{lane}"] += 1

    def check_keys_accepted(self):
        got = int(self.dut.o_keys_accepted.value)
        want = self.pending_keys.pop(self.cycle, 0)
        self.check(got == want, f"keys accepted {got}, expected {want}")

    def check_status(self):
        status = int(self.dut.o_mnt_status.value)
        wants = self.pending_status.pop(self.cycle, 0)
        for lane in range(self.lanes):
            want = wants[lane] if isinstance(wants, list) else wants
            got = status >> (4 * lane) & 0xF
            self.check(
                got == want, f"lane {lane}: action memory status {got:04b}, expected {want:04b}"
            )
            for name, bit in (("landed", LANDED), ("scrub_freed", FREED)):
                if got & want & bit:
                    self.seen[name] += 1

    def check_events(self):
        dut = self.dut
        lanes = self.pending_events.pop(self.cycle, [None] * self.lanes)
        names = (
            "result", "hit", "spill_hit", "miss", "uncorrectable", "bad_key", "route_hit",
            "route_miss", "green", "yellow", "red",
        )
        vectors = [int(getattr(dut, f"o_events_{name}").value) for name in names]
        stats_valid = int(dut.o_stats_valid.value)
        stats_rule = int(dut.o_stats_rule_id.value)
        stats_length = int(dut.o_stats_frame_length.value)
        for lane, outcome in enumerate(lanes):
            got = tuple(vector >> lane & 1 for vector in vectors)
            stats = (stats_valid >> lane & 1,)
            if outcome is None:
                self.check(got == (0,) * len(names), f"lane {lane}: events {got} without a result")
                self.check(stats == (0,), f"lane {lane}: statistics event without a result")
                continue
            kind = outcome.kind
            error = kind in ("uncorrectable", "bad_key", "meter_uncorrectable")
            metered, color = outcome.meter.metered, outcome.meter.color
            expect = (
                1,
                int(kind in ("tree_hit", "spill_hit")),
                int(kind == "spill_hit"),
                int(kind == "miss"),
                int(kind in ("uncorrectable", "meter_uncorrectable")),
                int(kind == "bad_key"),
                int(not error and outcome.route.route_hit),
                int(not error and not outcome.route.route_hit),
                int(metered and color == 0),
                int(metered and color == 1),
                int(metered and color == 2),
            )
            self.check(got == expect, f"lane {lane}: events {got}, expected {expect}")
            if outcome.result.hit:
                stats = (
                    stats_valid >> lane & 1,
                    stats_rule >> (15 * lane) & 0x7FFF,
                    stats_length >> (16 * lane) & 0xFFFF,
                )
                expect_stats = (1, outcome.result.rule_id, outcome.frame_length)
                self.check(
                    stats == expect_stats, f"lane {lane}: statistics {stats}, expected {expect_stats}"
                )
            else:
                self.check(stats == (0,), f"lane {lane}: statistics event for a result without a hit")

    def check_meter_ports(self):
        """The winner sent to the meter at the action read and its class two
        cycles later, for each lane."""
        dut = self.dut
        requests = self.pending_requests.pop(self.cycle, [None] * self.lanes)
        classes = self.pending_classes.pop(self.cycle, [None] * self.lanes)
        valid = int(dut.o_meter_req_valid.value)
        rule_ids = int(dut.o_meter_req_rule_id.value)
        lengths = int(dut.o_meter_req_frame_length.value)
        metered = int(dut.o_meter_metered.value)
        rate_classes = int(dut.o_meter_rate_class.value)
        for lane in range(self.lanes):
            outcome = requests[lane]
            want = outcome.meter_request if outcome is not None else None
            got = None
            if valid >> lane & 1:
                got = (rule_ids >> (15 * lane) & 0x7FFF, lengths >> (16 * lane) & 0xFFFF)
            self.check(got == want, f"lane {lane}: meter request {got}, expected {want}")
            outcome = classes[lane]
            want = outcome.meter_class if outcome is not None else 0
            got = (metered >> lane & 1, rate_classes >> (4 * lane) & 0xF)
            self.check(
                got == (int(want != 0), want), f"lane {lane}: meter class {got}, expected {want}"
            )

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

    async def write_action_rows(self, rows, flips=None, flip_lanes=None):
        """Writes random actions to the given rows through the maintenance bus.
        No key reads the memory meanwhile, so every row is written in its first
        cycle in the image entry. The flips of a row go into the copy of the lane
        that flip_lanes names (lane 0 by default)."""
        flips = flips or {}
        flip_lanes = flip_lanes or {}
        for row in rows:
            words = [self.rng.getrandbits(ACTION_DATA_W) for _ in range(ACTION_WORDS)]
            packed = 0
            for index, value in enumerate(words):
                packed |= value << (index * ACTION_DATA_W)
            row_flips = flips.get(row, ())
            flip_lane = flip_lanes.get(row, 0)
            if self.rng.random() < 0.2:
                await self.send_decoy(row)
            sent = await self.send(
                pack_command(MEM_ID_ACTION, row, packed, inject=row_flips, lane=flip_lane)
            )
            landed = sent + MNT_CMD_DELAY + 1 + MNT_STATUS_DELAY
            self.pending_status[landed] = LANDED
            while self.cycle < landed:
                await self.tick()
            self.model.ram_write(row, words, row_flips, lanes=[flip_lane])
            others = [lane for lane in range(self.lanes) if lane != flip_lane]
            self.model.ram_write(row, words, lanes=others)

    async def scrub_action_row(self, row):
        """A scrub read of one row, and the write-back of a corrected row."""
        sent = await self.send(pack_command(MEM_ID_ACTION, row, 0, scrub=True))
        read = sent + MNT_CMD_DELAY + 1
        outcome = read + 1 + MNT_STATUS_DELAY
        first = [0] * self.lanes
        second = [0] * self.lanes
        lane_states = []
        for lane in range(self.lanes):
            states = [self.model.ram_word(row, word, lane)[1] for word in range(ACTION_WORDS)]
            lane_states.append(states)
            if "uncorrectable" in states:
                first[lane] = UNCORRECTABLE | FREED
            elif "corrected" in states:
                first[lane] = CORRECTED
                second[lane] = FREED
            else:
                first[lane] = FREED
        self.pending_status[outcome] = first
        self.pending_status[outcome + 1] = second
        while self.cycle <= outcome + 1:
            await self.tick()
        for lane, states in enumerate(lane_states):
            if "uncorrectable" not in states:
                words = [self.model.ram_word(row, word, lane)[0] for word in range(ACTION_WORDS)]
                self.model.ram_write(row, words, lanes=[lane])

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


async def setup_rows(bench, rows, flips=None, flip_lanes=None):
    await bench.wait_init()
    await bench.write_action_rows(range(rows), flips, flip_lanes)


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
    bench.keys.extend(failing_key() for _ in range(200 * bench.lanes))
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
    """Ties between trees and the spill bank, misses, bad keys, errors on the
    tree path and on the action read, and the meter's colors, red drop and
    failures, against the model."""
    bench = await start(dut, 37)
    rng = bench.rng
    rows = 32
    code_w = bench.model.code_w

    # row 5: a double error in word 1; row 9: single errors in words 0 and 2, in
    # the last lane's copy
    flips = {5: (code_w + 4, code_w + 17), 9: (3, 2 * code_w + 30)}
    await setup_rows(bench, rows, flips, {9: bench.lanes - 1})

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
    cases += ["color_0", "color_1", "color_2", "red_drop", "meter_uncorrectable", "unmetered_hit"]
    cases += [f"report_lane{lane}" for lane in range(bench.lanes)]
    if profiles < MAX_PROFILES:
        cases.append("bad_key")
    if bench.trees > 1:
        cases.append("tree_tie")
    for name in cases:
        bench.check(bench.seen[name] > 0, f"case not reached: {name}")
    cocotb.log.info(f"merge cases {dict(bench.seen)}")
    bench.finish()


def random_select(rng, tables):
    """A route select: (ipv4 table, ipv4 enable, ipv6 table, ipv6 enable)."""
    choice = rng.random()
    ipv4_enable = int(choice < 0.25 or 0.5 <= choice < 0.8)
    ipv6_enable = int(0.25 <= choice < 0.8)
    return rng.randrange(tables), ipv4_enable, rng.randrange(tables), ipv6_enable


def route_key(rng, profiles, rows, trees, ipv4_rate=0.3):
    """A key whose last pipeline answers like a route walk: mostly hits, a few
    uncorrectable walks, beside rule answers in the other pipelines."""
    prios = [0, 1, 2, 3, 1000, 40000]
    controls = []
    for tree in range(4):
        last = tree == trees - 1
        controls.append(
            tree_control(
                hit=int(rng.random() < (0.8 if last else 0.4)),
                prio=rng.choice(prios),
                rule_id=rng.randrange(1 << 15),
                action_index=rng.randrange(rows * ACTION_WORDS),
                uncorrectable=int(rng.random() < (0.04 if last else 0.01)),
            )
        )
    spill = (int(rng.random() < 0.3), rng.choice(prios), rng.randrange(1 << 15))
    if profiles < MAX_PROFILES and rng.random() < 0.04:
        profile = rng.randrange(profiles, MAX_PROFILES)
    else:
        profile = rng.randrange(profiles)
    return make_key(rng, profile, controls, spill, ipv4=int(rng.random() < ipv4_rate))


@cocotb.test()
async def test_route_merge(dut):
    """Route results beside rule results: family selection, shared tables, route and
    profile commits around their commit points, default and fail next hops, errors on
    the route walk and on the action read, and the queue's route bits under
    back-pressure."""
    bench = await start(dut, 41)
    rng = bench.rng
    rows = 32
    code_w = bench.model.code_w
    profiles = bench.profiles
    trees = bench.trees
    tables = bench.route_tables

    # row 5 word 1 holds a double error, so a rule hit there loses its route hit
    await setup_rows(bench, rows, {5: (code_w + 4, code_w + 17)}, {5: bench.lanes - 1})

    # rule trees, route selects and next hops of every profile
    for profile in range(profiles):
        for tree in range(trees):
            bench.desc_write(bench.cycle + 1, profile, tree, 1, rng.randrange(1 << 16))
            await bench.tick()
        bench.default_write(bench.cycle + 1, profile, rng.getrandbits(ACTION_DATA_W))
        bench.route_select_write(bench.cycle + 2, profile, random_select(rng, tables))
        bench.next_hop_write(bench.cycle + 3, profile, rng.getrandbits(16))
        bench.commit(bench.cycle + 4, profile, (1 << trees) - 1, 0)
        await bench.ticks(6)

    # every table gets a descriptor, a few of them invalid
    for table in range(tables):
        valid = int(rng.random() < 0.85)
        bench.route_desc_write(bench.cycle + 1, table, valid, rng.randrange(1 << 16))
        bench.route_commit(bench.cycle + 2, table, 0)
        await bench.ticks(4)
    bench.fail_write(bench.cycle + 1, rng.getrandbits(ACTION_DATA_W))
    bench.fail_hop_write(bench.cycle + 2, rng.getrandbits(16))
    await bench.ticks(4)

    # directed keys: a rule hit on the failing action word beside a route walk that
    # hits, and a last-pipeline hit that would win the rule merge. Rule trees keep
    # their descriptors from here on, so the stub's address offset is known.
    def directed(profile, ipv4=0):
        controls = [0, 0, 0, 0]
        controls[trees - 1] = tree_control(1, 0, rng.randrange(8), rng.randrange(rows * 4))
        if trees > 1:
            offset = bench.model.root.visible(profile, 0)[1]
            controls[0] = tree_control(1, 5, 1, (5 * ACTION_WORDS + 1) ^ offset)
        return make_key(rng, profile, controls, ipv4=ipv4)

    point_boundary = Counter()
    epoch = 1
    for round_index in range(16):
        bench.keys.extend(route_key(rng, profiles, rows, trees) for _ in range(60 * bench.lanes))
        for _ in range(4):
            bench.keys.append(directed(rng.randrange(profiles), ipv4=rng.randrange(2)))
        await bench.ticks(6)

        # a route commit of one table or a profile commit with a new select and next
        # hop, its commit point placed where the keys around it are all admitted
        start_cycle = bench.cycle + 1
        if round_index % 2 == 0:
            table = rng.randrange(tables)
            valid = int(rng.random() < 0.9)
            bench.route_desc_write(start_cycle, table, valid, rng.randrange(1 << 16))
        else:
            profile = rng.randrange(profiles)
            bench.route_select_write(start_cycle, profile, random_select(rng, tables))
            bench.next_hop_write(start_cycle + 1, profile, rng.getrandbits(16))
        point = start_cycle + 4
        while any(
            (c - bench.slot_base) % ADMIT_SLOTS == IDLE_SLOT for c in range(point - 2, point + 2)
        ):
            point += 1
        if round_index % 2 == 0:
            bench.route_commit(point, table, epoch)
        else:
            bench.commit(point, profile, 0, epoch)
        epoch += 1

        # fail next hop written in consecutive cycles under traffic
        if round_index % 4 == 1:
            bench.fail_hop_write(point + 5, rng.getrandbits(16))
            bench.fail_hop_write(point + 6, rng.getrandbits(16))

        # the result port stalls now and then, so the queue fills with routed results
        if round_index % 3 == 2:
            bench.ready_pattern = lambda cycle: 0
            await bench.ticks(point + 45 - bench.cycle)
            bench.ready_pattern = lambda cycle: int(rng.random() < 0.7)
        else:
            await bench.ticks(point + 8 - bench.cycle)
        for offset in (-2, -1, 0, 1):
            if point + offset in bench.accepts_at:
                point_boundary[offset] += 1
        await bench.drain()

    # the query sees a route table in place of the last pipeline's tree
    for table in range(tables):
        bench.held["i_query_route"] = 1
        bench.held["i_query_table"] = table
        bench.held["i_query_profile"] = rng.randrange(profiles)
        bench.held["i_default_select"] = rng.randrange(profiles)
        bench.route_desc_write(bench.cycle + 1, table, 1, rng.randrange(1 << 16))
        await bench.ticks(2)
        bench.route_commit(bench.cycle + 1, table, epoch)
        epoch += 1
        await bench.ticks(3)
    bench.held["i_query_route"] = 0

    for offset in (-2, -1, 0, 1):
        bench.check(point_boundary[offset] >= 12, f"few keys at commit point {offset:+d}")
    cases = ["route_hit", "route_miss", "route_no_table", "route_error", "route_walk_error"]
    cases += ["route_hit_lost", "last_hit_masked", "credit_full", "exact_latency"]
    if trees > 1:
        cases += ["route_beside_rule_hit", "route_hit_lost_to_action"]
    for name in cases:
        bench.check(bench.seen[name] > 0, f"case not reached: {name}")
    cocotb.log.info(f"route boundary keys {dict(point_boundary)}, cases {dict(bench.seen)}")
    bench.finish()


def random_keep(rng):
    """TKEEP bits of one lane: mostly a key, sometimes empty or mixed."""
    choice = rng.random()
    if choice < 0.7:
        return FULL
    if choice < 0.85:
        return 0
    pattern = rng.choice(["one_set", "one_clear", "random"])
    if pattern == "one_set":
        return 1 << rng.randrange(KEY_KEEP_W)
    if pattern == "one_clear":
        return FULL ^ (1 << rng.randrange(KEY_KEEP_W))
    keep = rng.getrandbits(KEY_KEEP_W)
    return keep if keep not in (0, FULL) else 1


@cocotb.test()
async def test_lane_beats(dut):
    """Beats with full, empty and mixed TKEEP lanes: results per lane, empty lanes
    zero with their TKEEP clear, empty beats taken without a result or a credit,
    mixed lanes failed as bad keys, and every lane of a beat on one version across
    commits."""
    bench = await start(dut, 53)
    rng = bench.rng
    rows = 32
    await setup_rows(bench, rows)

    profiles = bench.profiles
    for profile in range(profiles):
        for tree in range(bench.trees):
            bench.desc_write(bench.cycle + 1, profile, tree, 1, rng.randrange(rows * 4))
            await bench.tick()
        bench.default_write(bench.cycle + 1, profile, rng.getrandbits(ACTION_DATA_W))
        await bench.tick()
        bench.commit(bench.cycle + 1, profile, (1 << bench.trees) - 1, 0)
        await bench.ticks(3)

    def beat():
        lanes = []
        for _ in range(bench.lanes):
            keep = random_keep(rng)
            key = random_key(rng, profiles, rows, bad_rate=0.05) if keep else 0
            lanes.append((key, keep))
        return Beat(tuple(lanes))

    boundary = Counter()
    epoch = 1
    for round_index in range(12):
        bench.keys.extend(beat() for _ in range(60))
        bench.keys.extend(Beat(((0, 0),) * bench.lanes) for _ in range(3))
        await bench.ticks(20)

        # a commit of one profile under the beats
        profile = rng.randrange(profiles)
        mask = rng.randrange(1 << bench.trees)
        start_cycle = bench.cycle + 1
        for tree in range(bench.trees):
            if mask >> tree & 1:
                bench.desc_write(start_cycle + tree, profile, tree, 1, rng.randrange(rows * 4))
        bench.default_write(start_cycle + 4, profile, rng.getrandbits(ACTION_DATA_W))
        point = start_cycle + 6
        bench.commit(point, profile, mask, epoch)
        epoch += 1
        if round_index % 2 == 1:
            bench.ready_pattern = lambda cycle: int(rng.random() < 0.3)
        await bench.ticks(point + 3 - bench.cycle)
        for offset in (-1, 0):
            if point + offset in bench.accepts_at:
                boundary[offset] += 1
        if round_index % 2 == 1:
            await bench.ticks(60)
        await bench.drain()

    cases = ["mixed_keep", "beat_keys_0", "beat_keys_1", "bad_key", "credit_full"]
    cases += ["exact_latency", "tree_hit", "miss"]
    if bench.lanes > 1:
        cases.append("beat_keys_2")
    for name in cases:
        bench.check(bench.seen[name] > 0, f"case not reached: {name}")
    bench.check(sum(boundary.values()) > 0, "no beat at a commit point")
    cocotb.log.info(f"lane cases {dict(bench.seen)}, commit boundary beats {dict(boundary)}")
    bench.finish()
