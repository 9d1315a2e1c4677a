import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from cocotb_coverage.coverage import CoverPoint, coverage_db

import meter_model as mm

SLOTS = 8
IDLE_SLOT = 7
MAX_ERRORS = 40
KEY_REPORT_FIRST = 34
KEY_REPORT_LAST = 46
CMD_REPORT_BEFORE = 4
CMD_REPORT_AFTER = 6
REPORT_HOLD = 14
COMMAND_LIMIT = 64
APPLY_LOW = 39
APPLY_BACK = 48
DATA_BITS = 68


class Cover:
    """Declared bins per test; a bin left empty fails the test."""

    def __init__(self, test):
        self.test = test
        self.bins = {}
        self.samplers = {}

    def declare(self, name, bins):
        bins = list(bins)
        self.bins[name] = dict.fromkeys(bins, 0)
        self.samplers[name] = CoverPoint(
            f"sk.meter.{self.test}.{name}", xf=lambda value: value, bins=bins
        )(lambda value: None)

    def hit(self, name, value):
        if name not in self.bins:
            return
        if value in self.bins[name]:
            self.bins[name][value] += 1
            self.samplers[name](value)

    def empty(self, name=None):
        names = [name] if name else self.bins
        return [f"{n}:{b}" for n in names for b, count in self.bins[n].items() if not count]

    def export(self):
        folder = os.environ.get("SK_COVERAGE_DIR", ".")
        os.makedirs(folder, exist_ok=True)
        coverage_db.export_to_yaml(os.path.join(folder, f"coverage_meter_{self.test}.yml"))


class Command:
    def __init__(self, op, index, row=None, not_before=0, injection=None):
        self.op = op
        self.index = index
        self.row = row or mm.FULL
        self.not_before = not_before
        self.injection = injection
        self.taken = None
        self.executed = None
        self.result = None
        self.got = None
        self.got_uncorrectable = None


def pack(values, width):
    word = 0
    for position, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (position * width)
    return word


def field(word, position, width):
    return (word >> (position * width)) & ((1 << width) - 1)


class MeterBench:
    def __init__(self, dut, test, salt):
        self.dut = dut
        self.test = test
        self.rng = random.Random(cocotb.RANDOM_SEED * 7919 + salt)
        self.rules = int(dut.RULES.value)
        self.lanes = int(dut.LANES.value)
        self.banks = self.lanes * self.lanes
        self.code_bits = DATA_BITS + (self.lanes - 1) + 8
        self.cover = Cover(test)
        self.errors = []
        self.context = ""
        self.cycle = 0
        self.reset_cycle = 0
        self.in_reset = True
        self.new_state()
        for name in (
            "rst_n", "req_valid", "req_rule_id", "req_length", "class_metered", "class_rate",
            "peak_rate", "commit_rate", "peak_burst", "commit_burst", "red_drop", "apply",
            "cmd_valid", "cmd_op", "cmd_rule_id", "cmd_class", "cmd_peak", "cmd_commit",
            "sweep_enable", "inj_armed", "inj_mem_id", "inj_two", "inj_pos0", "inj_pos1",
            "inj_lane",
        ):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())

    def new_state(self):
        self.settings = mm.Settings(self.cycle + 1)
        self.model = mm.MeterModel(self.rules, self.lanes, self.settings)
        self.model.event = self.model_event
        self.beats = {}
        self.plan = {}
        self.traffic = None
        self.staged = [mm.Profile()] * mm.PROFILES
        self.staged_driven = None
        self.apply_at = None
        self.last_apply = None
        self.apply_count = 0
        self.apply_ready_seen = False
        self.apply_ready_now = False
        self.first_ready = None
        self.apply_was_first = False
        self.commands = deque()
        self.current = None
        self.done_commands = []
        self.sweep = False
        self.sweep_since = None
        self.sweep_disabled_at = None
        self.sweep_reports_allowed = False
        self.passes = None
        self.pass_cycles = []
        self.sweep_steps = []
        self.inj = None
        self.inj_clear_at = None
        self.inj_driven = {}
        self.inj_taken = []
        self.inj_expected = []
        self.expected_reports = []
        self.observed_reports = []
        self.report_log = []
        # METER_TRACE=1 logs every accepted beat and METER_WATCH=row,row the keys and
        # commands of those rows, for reproducing a failure by hand
        self.trace = bool(os.environ.get("METER_TRACE"))
        self.watch = {int(w) for w in os.environ.get("METER_WATCH", "").split(",") if w}
        self.free_report_rows = set()
        self.responses = {}
        self.init_done = False
        self.init_cycle = None
        self.recent_keys = {}
        self.recent_commands = {}
        self.outcomes = []
        self.key_hooks = []
        self.cycle_hooks = []
        self.key_count = 0
        self.metered_count = 0
        self.colors = [0, 0, 0]

    def model_event(self, name):
        if name.split("_")[0] in ("equal", "older", "newer"):
            self.cover.hit("tag_rule", name)
        else:
            self.cover.hit("outcome", name)

    def error(self, text):
        message = f"cycle {self.cycle}: {text}{self.context}"
        self.errors.append(message)
        self.dut._log.error(message)
        if len(self.errors) >= MAX_ERRORS:
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")

    def slot(self, cycle):
        return (cycle - self.reset_cycle) % SLOTS

    def slot_free(self, cycle):
        return self.slot(cycle) != IDLE_SLOT

    # reset and initialization
    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("req_valid", "class_metered", "apply", "cmd_valid", "inj_armed"):
            getattr(dut, name).value = 0
        self.in_reset = True
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
            if int(dut.cmd_ready.value):
                self.error("command ready in reset")
        dut.rst_n.value = 1
        self.reset_cycle = self.cycle
        self.in_reset = False
        sweep = self.sweep
        self.new_state()
        self.set_sweep(sweep)
        self.dut.sweep_enable.value = int(sweep)

    async def wait_init(self, limit=None):
        limit = limit or 4 * self.rules + 200
        start = self.cycle
        while not self.init_done:
            await self.step()
            if self.cycle - start > limit:
                raise AssertionError("initialization did not end")
        if self.init_cycle - self.reset_cycle < self.rules:
            self.error(f"initialization ended after {self.init_cycle - self.reset_cycle} cycles")

    # one cycle: check what the last edge produced, then drive this cycle's inputs
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle

        init_done = int(dut.init_done.value)
        cmd_ready = int(dut.cmd_ready.value)
        if init_done and not self.init_done:
            self.init_done = True
            self.init_cycle = cycle
        elif self.init_done and not init_done:
            self.error("o_init_done fell without a reset")
        if cmd_ready and not init_done:
            self.error("command ready before the initialization ended")

        self.check_injection_taken(int(dut.inj_taken.value))
        if int(dut.cmd_done.value):
            self.command_done()
        self.check_responses(cycle - mm.STAGE_RESULT)
        self.collect_reports()
        self.check_clocks()
        self.check_sweep_passes()
        self.check_apply_ready(int(dut.apply_ready.value))

        for hook in self.cycle_hooks:
            hook(cycle)
        for stale in [a for a in self.plan if a < cycle]:
            del self.plan[stale]

        # acceptance of this cycle's beat
        if self.init_done and self.slot_free(cycle):
            beat = self.plan.pop(cycle, None)
            if beat is None and self.traffic is not None:
                beat = self.traffic(cycle)
            if beat is not None and any(key is not None for key in beat):
                self.beats[cycle] = beat
                if self.trace:
                    keys = " ".join(
                        "-" if key is None else f"{self.model.index(key.rule_id)}/{int(key.metered)}"
                        for key in beat
                    )
                    self.dut._log.info(f"accepted {cycle}: {keys}")
        else:
            self.plan.pop(cycle, None)
        self.drive_keys(cycle)

        self.drive_profiles(cycle)
        self.drive_inject()
        await self.drive_command(cmd_ready)

    # keys
    def drive_keys(self, cycle):
        dut = self.dut
        beat = self.beats.get(cycle - mm.STAGE_REQ)
        valid = rule_ids = lengths = 0
        for lane in range(self.lanes):
            key = beat[lane] if beat else None
            if key is not None and key.valid:
                valid |= 1 << lane
                rule_ids |= key.rule_id << (mm.RULE_ID_BITS * lane)
                lengths |= key.length << (16 * lane)
            else:
                rule_ids |= self.rng.getrandbits(mm.RULE_ID_BITS) << (mm.RULE_ID_BITS * lane)
                lengths |= self.rng.getrandbits(16) << (16 * lane)
        dut.req_valid.value = valid
        dut.req_rule_id.value = rule_ids
        dut.req_length.value = lengths

        beat = self.beats.get(cycle - mm.STAGE_CLASS)
        metered = classes = 0
        for lane in range(self.lanes):
            key = beat[lane] if beat else None
            if key is not None and key.valid:
                metered |= int(key.metered) << lane
                classes |= key.rate_class << (4 * lane)
            else:
                classes |= self.rng.getrandbits(4) << (4 * lane)
        dut.class_metered.value = metered
        dut.class_rate.value = classes

    def check_responses(self, accepted):
        dut = self.dut
        colors = int(dut.rsp_color.value)
        drops = int(dut.rsp_drop.value)
        uncorrectables = int(dut.rsp_uncorrectable.value)
        beat = self.beats.pop(accepted, None)
        if beat is None:
            if colors or drops or uncorrectables:
                self.error(
                    f"response {colors:#x}/{drops:#x}/{uncorrectables:#x} for cycle {accepted} "
                    "without a metered key"
                )
            return
        watched = [key for key in beat if key is not None and self.model.index(key.rule_id) in self.watch]
        if watched:
            index = self.model.index(watched[0].rule_id)
            self.dut._log.info(f"row {index} before {self.model.row(index)}")
        outcomes, reports = self.model.beat(accepted, beat)
        for lane, key in enumerate(beat):
            if key is not None and self.model.index(key.rule_id) in self.watch:
                rate_class = key.rate_class
                self.dut._log.info(
                    f"key accepted {accepted} lane {lane} row {self.model.index(key.rule_id)} "
                    f"metered {int(key.metered)} class {rate_class} length {key.length} "
                    f"clocks {self.settings.clocks(rate_class, accepted)} "
                    f"profile {self.settings.profile(rate_class, accepted)} -> {outcomes[lane]} "
                    f"row after {self.model.row(self.model.index(key.rule_id))}"
                )
        for report in reports:
            report.first = accepted + KEY_REPORT_FIRST
            report.last = accepted + KEY_REPORT_LAST
            self.expected_reports.append(report)
        for lane, (key, outcome) in enumerate(zip(beat, outcomes)):
            color = field(colors, lane, 2)
            drop = (drops >> lane) & 1
            uncorrectable = (uncorrectables >> lane) & 1
            if key is not None and key.valid:
                self.key_count += 1
            if not outcome.metered:
                if color or drop or uncorrectable:
                    self.error(
                        f"lane {lane} key accepted {accepted} is not metered, response color "
                        f"{color} drop {drop} uncorrectable {uncorrectable}"
                    )
                continue
            self.metered_count += 1
            self.note_key(accepted, lane, key, outcome)
            self.responses[(accepted, lane)] = (color, drop, uncorrectable)
            if not outcome.checked:
                continue
            text = (
                f"lane {lane} key accepted {accepted} rule {key.rule_id} class {key.rate_class} "
                f"length {key.length} ({outcome.source}, distance {outcome.distance})"
            )
            if outcome.uncorrectable:
                if not uncorrectable:
                    self.error(f"{text}: expected uncorrectable, got color {color} drop {drop}")
                continue
            if uncorrectable:
                self.error(f"{text}: unexpected uncorrectable, expected {mm.COLORS[outcome.color]}")
            elif color != outcome.color or drop != int(outcome.drop):
                self.error(
                    f"{text}: expected {mm.COLORS[outcome.color]} drop {int(outcome.drop)}, "
                    f"got {mm.COLORS[color] if color < 3 else color} drop {drop}"
                )
            self.colors[outcome.color] += 1

    def note_key(self, accepted, lane, key, outcome):
        """Cover points of one metered key, and command offsets of keys after a command."""
        index = self.model.index(key.rule_id)
        color = "fail" if outcome.uncorrectable else mm.COLORS[outcome.color]
        if outcome.source == "pair":
            self.cover.hit("distance_lanes_color", f"pair_{color}")
        elif outcome.before_lane >= 0:
            distance = outcome.distance if outcome.distance <= 8 else "far"
            self.cover.hit(
                "distance_lanes_color", f"d{distance}_{outcome.before_lane}to{lane}_{color}"
            )
        loop = accepted + mm.STAGE_LOOP
        self.recent_keys.setdefault(index, deque(maxlen=8)).append(loop)
        for executed, op in self.recent_commands.get(index, ()):
            offset = loop - executed
            if 0 < offset <= 6:
                self.cover.hit("command_offset", f"{mm.OPS[op]}_{offset:+d}")
        for hook in self.key_hooks:
            hook(accepted, lane, index, key, outcome)

    # reports
    def collect_reports(self):
        dut = self.dut
        valid = int(dut.report_valid.value)
        if valid:
            uncorrectable = int(dut.report_uncorrectable.value)
            sweep = int(dut.report_sweep.value)
            banks = int(dut.report_bank.value)
            rows = int(dut.report_row.value)
            for bank in range(self.banks):
                if not (valid >> bank) & 1:
                    continue
                reported_bank = field(banks, bank, 2)
                if reported_bank != bank:
                    self.error(f"report on port {bank} names bank {reported_bank}")
                seen = (
                    self.cycle, bank, field(rows, bank, mm.RULE_ID_BITS),
                    bool((uncorrectable >> bank) & 1), bool((sweep >> bank) & 1),
                )
                self.observed_reports.append(seen)
                self.report_log.append(seen)
        self.match_reports()

    def match_reports(self):
        left = []
        sweep_rows = {}
        for seen in self.observed_reports:
            cycle, bank, row, uncorrectable, sweep = seen
            if row in self.free_report_rows:
                continue
            match = None
            for expected in self.expected_reports:
                if (
                    expected.bank == bank
                    and expected.row == row
                    and expected.uncorrectable == uncorrectable
                    and expected.sweep == sweep
                    and expected.first <= cycle <= expected.last
                ):
                    match = expected
                    break
            if match is not None:
                self.expected_reports.remove(match)
                continue
            if sweep and self.sweep_reports_allowed:
                sweep_rows.setdefault(row, []).append((bank, uncorrectable))
                continue
            if self.cycle - cycle > REPORT_HOLD:
                self.error(
                    f"unexpected report in cycle {cycle}: bank {bank} row {row} "
                    f"uncorrectable {int(uncorrectable)} sweep {int(sweep)}"
                )
                continue
            left.append(seen)
        self.observed_reports = left
        for row, reports in sweep_rows.items():
            for bank, uncorrectable in reports:
                problem = self.model.sweep_report(bank, row, uncorrectable)
                if problem:
                    self.error(problem)
                kind = "uncorrectable" if uncorrectable else "corrected"
                self.cover.hit("outcome", f"sweep_{kind}")
            self.model.sweep_step(row, any(u for _, u in reports))
            self.sweep_steps.append((self.cycle, row, reports))
        kept = []
        for expected in self.expected_reports:
            if self.cycle > expected.last + REPORT_HOLD:
                if not expected.optional:
                    self.error(
                        f"missing report bank {expected.bank} row {expected.row} uncorrectable "
                        f"{int(expected.uncorrectable)} sweep {int(expected.sweep)} ({expected.tag})"
                    )
            else:
                kept.append(expected)
        self.expected_reports = kept

    # profiles and clocks
    def stage(self, profiles):
        self.staged = list(profiles)

    def drive_profiles(self, cycle):
        dut = self.dut
        if self.staged_driven is not self.staged:
            profiles = self.staged
            dut.peak_rate.value = pack([p.peak_rate for p in profiles], mm.RATE_BITS)
            dut.commit_rate.value = pack([p.commit_rate for p in profiles], mm.RATE_BITS)
            dut.peak_burst.value = pack([p.peak_burst for p in profiles], mm.BURST_BITS)
            dut.commit_burst.value = pack([p.commit_burst for p in profiles], mm.BURST_BITS)
            dut.red_drop.value = pack([int(p.red_drop) for p in profiles], 1)
            self.staged_driven = self.staged
        apply = 0
        if self.apply_at is not None and cycle >= self.apply_at and self.apply_ready_now:
            apply = 1
            self.apply_was_first = self.first_ready == cycle
            self.apply_at = None
            self.settings.apply(cycle, self.staged)
            self.last_apply = cycle
            self.apply_count += 1
            self.apply_ready_seen = False
        dut.apply.value = apply

    def check_apply_ready(self, ready):
        if ready and not self.apply_ready_now:
            self.first_ready = self.cycle
        self.apply_ready_now = ready
        if self.last_apply is None:
            return
        since = self.cycle - self.last_apply
        if 0 < since <= APPLY_LOW and ready:
            self.error(f"apply ready {since} cycles after an apply")
        if ready:
            self.apply_ready_seen = True
        elif since > APPLY_BACK and not self.apply_ready_seen:
            self.error(f"apply not ready {since} cycles after an apply")
            self.apply_ready_seen = True

    def check_clocks(self):
        dut = self.dut
        peaks = int(dut.peak_clock.value)
        commits = int(dut.commit_clock.value)
        when = self.cycle - mm.CLOCK_DELAY
        expected_peaks = expected_commits = 0
        for k in range(1, mm.PROFILES):
            peak, commit = self.settings.clocks(k, when)
            expected_peaks |= peak << (32 * k)
            expected_commits |= commit << (32 * k)
        if peaks != expected_peaks or commits != expected_commits:
            for k in range(mm.PROFILES):
                got = (field(peaks, k, 32), field(commits, k, 32))
                want = (field(expected_peaks, k, 32), field(expected_commits, k, 32))
                if got != want:
                    self.error(f"clocks of profile {k} read {got}, expected {want} (V of cycle {when})")
                    break

    # sweep
    def set_sweep(self, enable):
        if enable and not self.sweep:
            self.sweep_since = self.cycle
        if not enable and self.sweep:
            self.sweep_disabled_at = self.cycle
        self.sweep = enable
        self.dut.sweep_enable.value = int(enable)

    def check_sweep_passes(self):
        passes = int(self.dut.sweep_passes.value)
        if self.passes is None:
            self.passes = passes
            return
        if passes != self.passes:
            if passes != (self.passes + 1) & 0xFFFFFFFF:
                self.error(f"sweep passes went from {self.passes} to {passes}")
            if not self.sweep and self.cycle - self.sweep_disabled_at > 8:
                self.error("a sweep pass ended with the sweep disabled")
            self.passes = passes
            self.pass_cycles.append(self.cycle)
            self.sweep_since = self.cycle
        if self.sweep and self.init_done:
            bound = 16 * self.rules + self.model.repairs + 64
            if self.cycle - self.sweep_since > bound:
                self.error(f"no sweep pass ended in {self.cycle - self.sweep_since} cycles")
                self.sweep_since = self.cycle

    async def sweep_passes(self, count, limit=None):
        """Run until count passes have ended with the sweep enabled."""
        target = len(self.pass_cycles) + count
        limit = self.cycle + (limit or (count + 1) * (16 * self.rules + 100))
        while len(self.pass_cycles) < target:
            await self.step()
            if self.cycle > limit:
                raise AssertionError("sweep passes did not end")

    # errors
    def arm(self, bank=None, mem_id=None, positions=(0,), lane=None):
        mem_id = mm.MEM_ID_METER + bank if mem_id is None else mem_id
        self.inj_clear_at = None
        self.inj = {
            "mem_id": mem_id,
            "two": len(positions) > 1,
            "pos0": positions[0],
            "pos1": positions[-1] if len(positions) > 1 else self.rng.randrange(self.code_bits),
            "lane": self.rng.randrange(2) if lane is None else lane,
        }

    def injection_target(self, cycle):
        """(bank, kind) that a write or reset executing in cycle takes, or None."""
        inj = self.inj_driven.get(cycle)
        if inj is None:
            return None
        bank = inj["mem_id"] - mm.MEM_ID_METER
        if not 0 <= bank < self.banks:
            return None
        kind = "double" if inj["two"] and inj["pos0"] != inj["pos1"] else "single"
        return bank, kind

    def drive_inject(self):
        dut = self.dut
        if self.inj_clear_at is not None and self.cycle >= self.inj_clear_at:
            self.inj = None
            self.inj_clear_at = None
        self.inj_driven.pop(self.cycle - 80, None)
        self.inj_driven[self.cycle] = self.inj
        if self.inj is None:
            dut.inj_armed.value = 0
            return
        dut.inj_armed.value = 1
        dut.inj_mem_id.value = self.inj["mem_id"]
        dut.inj_two.value = int(self.inj["two"])
        dut.inj_pos0.value = self.inj["pos0"]
        dut.inj_pos1.value = self.inj["pos1"]
        dut.inj_lane.value = self.inj["lane"] & 1

    def check_injection_taken(self, taken):
        if taken:
            self.inj_taken.append(self.cycle)
            if self.inj is None or self.inj_clear_at is not None:
                self.error("injection taken while none was armed")
            # the ecc unit clears the arm in the cycle after the pulse
            self.inj_clear_at = self.cycle + 1
        kept = []
        for executed in self.inj_expected:
            pulses = [c for c in self.inj_taken if executed - 1 <= c <= executed + 2]
            if self.cycle <= executed + 2:
                kept.append(executed)
                continue
            if len(pulses) != 1:
                self.error(f"{len(pulses)} injection pulses for the write executed in {executed}")
            for c in pulses:
                self.inj_taken.remove(c)
        self.inj_expected = kept
        stale = [c for c in self.inj_taken if self.cycle - c > 4]
        for c in stale:
            self.error(f"injection taken in {c} with no write or reset executing")
            self.inj_taken.remove(c)

    # commands
    def issue(self, op, index, row=None, delay=0):
        command = Command(op, index, row, self.cycle + delay)
        self.commands.append(command)
        return command

    async def drive_command(self, ready):
        dut = self.dut
        if self.current is None and self.commands and self.commands[0].not_before <= self.cycle:
            self.current = self.commands.popleft()
            command = self.current
            dut.cmd_valid.value = 1
            dut.cmd_op.value = command.op
            dut.cmd_rule_id.value = command.index
            row = command.row
            if command.op != mm.WRITE:
                row = mm.Row(self.rng.getrandbits(4), self.rng.getrandbits(32), self.rng.getrandbits(32))
            dut.cmd_class.value = row.rate_class
            dut.cmd_peak.value = row.peak
            dut.cmd_commit.value = row.commit
            # a ready that looks at valid shows only after the write
            await Timer(1, unit="ns")
            ready = int(dut.cmd_ready.value)
        command = self.current
        if command is not None and command.taken is None:
            if ready and self.init_done:
                command.taken = self.cycle
                return
            dut.cmd_valid.value = 1
            return
        dut.cmd_valid.value = 0
        dut.cmd_op.value = self.rng.getrandbits(2)
        dut.cmd_rule_id.value = self.rng.getrandbits(mm.RULE_ID_BITS)

    def command_done(self):
        cycle = self.cycle
        executed = cycle - 1
        command = self.current
        if command is None or command.taken is None:
            self.error("command done without a command taken")
            return
        self.current = None
        command.executed = executed
        if executed + 2 - command.taken > COMMAND_LIMIT:
            self.error(f"command taken in {command.taken} executed in {executed}")
        if executed <= command.taken:
            self.error(f"command taken in {command.taken} executed in {executed}")
        beat = self.beats.get(executed - mm.STAGE_LOOP)
        if beat and any(key is not None and key.valid and key.metered for key in beat):
            self.error(f"command executed in {executed} beside a metered key at the loop stage")

        position = executed - mm.STAGE_LOOP
        injection = None
        spot = "data"
        if command.op != mm.READ:
            injection = self.injection_target(executed)
            if injection is not None:
                inj = self.inj_driven[executed]
                self.inj_expected.append(executed)
                spot = self.position_kind([inj["pos0"]] + ([inj["pos1"]] if inj["two"] else []))
                self.cover.hit("injection", f"b{injection[0]}_{injection[1]}_{spot}")
        command.injection = injection
        for loop in self.recent_keys.get(command.index, ()):
            offset = loop - executed
            if -6 <= offset < 0:
                self.cover.hit("command_offset", f"{mm.OPS[command.op]}_{offset:+d}")
        self.recent_commands.setdefault(command.index, deque(maxlen=4)).append(
            (executed, command.op)
        )
        result = self.model.command(
            position, command.op, command.index, command.row, injection, spot
        )
        if command.index in self.watch:
            self.dut._log.info(
                f"{mm.OPS[command.op]} row {command.index} taken {command.taken} executed "
                f"{executed} injection {injection} {self.inj_driven.get(executed)}"
            )
        command.result = result
        self.done_commands.append(command)
        if command.op == mm.READ:
            self.cover.hit("command_forwarded", "forwarded" if result.forwarded else "memory")
        for report in result.reports:
            report.first = executed - CMD_REPORT_BEFORE
            report.last = executed + CMD_REPORT_AFTER
            self.expected_reports.append(report)
            self.cover.hit("outcome", "read_uncorrectable" if report.uncorrectable else "read_corrected")
        if command.op != mm.READ:
            return
        dut = self.dut
        got = mm.Row(
            int(dut.cmd_rsp_class.value), int(dut.cmd_rsp_peak.value), int(dut.cmd_rsp_commit.value)
        )
        uncorrectable = bool(int(dut.cmd_uncorrectable.value))
        command.got = got
        command.got_uncorrectable = uncorrectable
        if not result.checked:
            return
        if got != result.row or uncorrectable != result.uncorrectable:
            self.error(
                f"read of row {command.index} executed in {executed} returned {got} "
                f"uncorrectable {int(uncorrectable)}, expected {result.row} "
                f"uncorrectable {int(result.uncorrectable)}"
            )

    def position_kind(self, positions):
        data = DATA_BITS + self.lanes - 1
        kinds = set()
        for position in positions:
            if self.lanes > 1 and position == DATA_BITS:
                kinds.add("tag")
            elif position < data:
                kinds.add("data")
            elif position < data + 7:
                kinds.add("check")
            else:
                kinds.add("parity")
        for kind in ("tag", "parity", "check", "data"):
            if kind in kinds:
                return kind
        return "data"

    async def command(self, op, index, row=None, limit=400):
        """Issue one command and run until it is done."""
        command = self.issue(op, index, row)
        start = self.cycle
        while command.executed is None:
            await self.step()
            if self.cycle - start > limit:
                raise AssertionError(f"command on row {index} not done in {limit} cycles")
        return command

    async def idle_until_quiet(self, limit=200):
        """Run until no key, command or report is outstanding."""
        saved = self.traffic
        self.traffic = None
        start = self.cycle
        while (
            self.beats
            or self.plan
            or self.commands
            or self.current is not None
            or self.expected_reports
            or self.observed_reports
            or self.inj_expected
        ):
            await self.step()
            if self.cycle - start > limit:
                raise AssertionError("bench did not settle")
        for _ in range(REPORT_HOLD + 2):
            await self.step()
        self.traffic = saved

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    # stimulus helpers
    def random_profile(self, kind=None):
        rng = self.rng
        kind = kind or rng.choice(["tight", "tight", "tight", "loose", "zero", "wide"])
        if kind == "zero":
            return mm.Profile(0, 0, 0, 0, rng.random() < 0.5)
        if kind == "wide":
            return mm.Profile(
                rng.getrandbits(31), rng.getrandbits(31),
                rng.choice([(1 << 25) - 1, rng.getrandbits(25)]), rng.getrandbits(25),
                rng.random() < 0.5,
            )
        scale = 1 << 24
        peak_rate = rng.randrange(8 * scale, 120 * scale) + rng.getrandbits(24)
        commit_rate = rng.randrange(1 * scale, peak_rate)
        if kind == "tight":
            peak_burst = rng.randrange(1500, 6000)
            commit_burst = rng.randrange(0, peak_burst)
        else:
            peak_burst = rng.randrange(20000, 200000)
            commit_burst = rng.randrange(5000, peak_burst)
        return mm.Profile(peak_rate, commit_rate, peak_burst, commit_burst, rng.random() < 0.5)

    def random_profiles(self):
        return [mm.Profile()] + [self.random_profile() for _ in range(1, mm.PROFILES)]

    def length(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.05:
            return 0
        if choice < 0.08:
            return 0xFFFF
        if choice < 0.8:
            return rng.randrange(64, 1519)
        return rng.randrange(1, 9600)

    def rule_for(self, index):
        """A rule ID on row index, often an alias above RULES."""
        aliases = (1 << mm.RULE_ID_BITS) // self.rules
        return index + self.rules * (self.rng.randrange(aliases) if self.rng.random() < 0.4 else 0)

    def safe_row(self, rate_class=None, cycle=None):
        """A row for a write command that stays out of the sweep's lag band for the
        length of a test."""
        rng = self.rng
        rate_class = rng.randrange(16) if rate_class is None else rate_class
        cycle = self.cycle if cycle is None else cycle
        peak, commit = self.settings.clocks(rate_class, cycle)
        spread = 1 << 27
        return mm.Row(
            rate_class,
            (peak + rng.randrange(-spread, spread)) & mm.MASK,
            (commit + rng.randrange(-spread, spread)) & mm.MASK,
        )

    def finish(self):
        self.cover.export()
        empty = self.cover.empty()
        problems = list(self.errors)
        if empty:
            problems.append(f"{len(empty)} cover bins not hit: {' '.join(empty[:40])}")
        self.dut._log.info(
            f"{self.key_count} keys, {self.metered_count} metered, colors {self.colors}, "
            f"sources {self.model.stats}, {len(self.done_commands)} commands, "
            f"{self.apply_count} applies, {len(self.pass_cycles)} sweep passes"
        )
        assert not problems, f"{len(problems)} problems, first: " + " | ".join(problems[:4])
