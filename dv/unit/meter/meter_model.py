"""One meter update at a time, in key order, as the interface specification gives it."""

from dataclasses import dataclass, field

W = 32
MASK = (1 << W) - 1
HALF = 1 << (W - 1)
FRAC = 24
ACC_MASK = (1 << (W + FRAC)) - 1
PROFILES = 16
WINDOW = 5
REBASE_LAG = 1 << 30
RULE_ID_BITS = 15
RATE_BITS = 31
BURST_BITS = 25

GREEN, YELLOW, RED = 0, 1, 2
COLORS = ("green", "yellow", "red")
READ, WRITE, RESET = 0, 1, 2
OPS = ("read", "write", "reset")
MEM_ID_METER = 0x48

# stages after acceptance
STAGE_REQ = 34
STAGE_CLASS = 36
STAGE_LOOP = 38
STAGE_RESULT = 39
CLOCK_DELAY = 37


def at_most(x, y):
    """x <= y modulo 2^W."""
    return ((y - x) & MASK) < HALF


@dataclass(frozen=True)
class Row:
    rate_class: int = 0
    peak: int = 0
    commit: int = 0


FULL = Row()


@dataclass(frozen=True)
class Profile:
    peak_rate: int = 0
    commit_rate: int = 0
    peak_burst: int = 0
    commit_burst: int = 0
    red_drop: bool = False


def bucket(finish, clock, burst, length):
    """(passes, new finish) of one bucket."""
    if at_most(finish, clock):
        return length <= burst, (clock + length) & MASK
    return at_most(finish, (clock + burst - length) & MASK), (finish + length) & MASK


def apply_key(row, rate_class, length, peak_clock, commit_clock, profile):
    """(color, new row) of a metered key of class rate_class and frame length."""
    if row.rate_class != rate_class:
        peak, commit = peak_clock, commit_clock
    else:
        peak, commit = row.peak, row.commit
    peak_pass, peak_next = bucket(peak, peak_clock, profile.peak_burst, length)
    commit_pass, commit_next = bucket(commit, commit_clock, profile.commit_burst, length)
    if not peak_pass:
        return RED, Row(rate_class, peak, commit)
    if commit_pass:
        return GREEN, Row(rate_class, peak_next, commit_next)
    return YELLOW, Row(rate_class, peak_next, commit)


def lag(row, peak_clock, commit_clock):
    """(peak, commit): which finish values the sweep moves up to their clocks, those of
    a nonzero class lagging their clock by more than 2^30."""
    if row.rate_class == 0:
        return False, False
    return tuple(
        REBASE_LAG < (clock - finish) & MASK < HALF
        for finish, clock in ((row.peak, peak_clock), (row.commit, commit_clock))
    )


def rebased(row, peak_clock, commit_clock):
    """The row as a sweep step with these clocks writes it back."""
    peak_lags, commit_lags = lag(row, peak_clock, commit_clock)
    return Row(
        row.rate_class,
        peak_clock if peak_lags else row.peak,
        commit_clock if commit_lags else row.commit,
    )


class Settings:
    """Profiles in force by acceptance cycle, and the two clocks of every profile.

    Each accumulator is a run of segments (first cycle, accumulator there, rate), a
    new one starting in the cycle after each apply.
    """

    def __init__(self, start=0):
        self.history = [(-(1 << 60), [Profile()] * PROFILES)]
        self.segments = [[(start, 0, 0, 0)] for _ in range(PROFILES)]

    def apply(self, cycle, profiles):
        first = cycle + 1
        self.history.append((first, list(profiles)))
        for k in range(1, PROFILES):
            peak, commit = self.accumulators(k, first)
            self.segments[k].append(
                (first, peak, commit, (profiles[k].peak_rate, profiles[k].commit_rate))
            )

    def profile(self, k, cycle):
        for first, profiles in reversed(self.history):
            if first <= cycle:
                return profiles[k]
        raise AssertionError("no profile history")

    def accumulators(self, k, cycle):
        for first, peak, commit, rates in reversed(self.segments[k]):
            if first <= cycle:
                if rates == 0:
                    return peak, commit
                steps = cycle - first
                return (peak + rates[0] * steps) & ACC_MASK, (commit + rates[1] * steps) & ACC_MASK
        return 0, 0

    def clocks(self, k, cycle):
        """(V^P, V^C) for keys accepted in cycle."""
        if k == 0:
            return 0, 0
        peak, commit = self.accumulators(k, cycle)
        return peak >> FRAC, commit >> FRAC


@dataclass
class Key:
    rule_id: int
    length: int
    rate_class: int
    metered: bool
    valid: bool = True


@dataclass
class Outcome:
    metered: bool
    color: int = 0
    drop: bool = False
    uncorrectable: bool = False
    checked: bool = True
    source: str = ""
    distance: int = 0
    before_lane: int = -1


@dataclass
class Report:
    bank: int
    row: int
    uncorrectable: bool
    sweep: bool
    first: int
    last: int
    optional: bool = False
    tag: str = ""


@dataclass
class CommandResult:
    row: Row
    uncorrectable: bool
    checked: bool
    forwarded: bool
    reports: list = field(default_factory=list)


class MeterModel:
    """Meter rows by rule index in key order, with the error state of every bank row.

    Every update carries an acceptance cycle: a key its own, a command the cycle 38
    before it executes. A key or command within WINDOW cycles after an update of
    its row takes that update's row and ignores its memory read. A row whose banks
    a two-lane build leaves undefined (an uncorrectable read while the repair entry
    may be busy) is unchecked until a command writes it.
    """

    def __init__(self, rules, lanes, settings, repair_window=20):
        self.rules = rules
        self.lanes = lanes
        self.banks = lanes * lanes
        self.settings = settings
        self.rows = {}
        self.errors = {}
        self.last_update = {}
        self.last_lane = {}
        self.unknown = set()
        self.repair_window = repair_window
        self.last_repair = None
        self.repairs = 0
        self.positions = {}
        self.versions = {}
        self.writes = 0
        self.read_before = set()
        self.event = lambda name: None
        self.stats = {"forwarded": 0, "memory": 0, "pair": 0, "failed": 0}

    def index(self, rule_id):
        return rule_id % self.rules

    def row(self, index):
        return self.rows.get(index, FULL)

    def reader_banks(self, lane):
        if self.lanes == 1:
            return [0]
        return [lane, 2 + lane]

    def writer_banks(self, lane):
        if self.lanes == 1:
            return [0]
        return [2 * lane, 2 * lane + 1]

    def clean(self, index, banks):
        self.writes += 1
        for bank in banks:
            if (bank, index) in self.errors and (bank, index) not in self.read_before:
                self.event("hidden")
            self.errors.pop((bank, index), None)
            self.read_before.discard((bank, index))
            self.versions[(bank, index)] = self.writes

    def clean_all(self, index):
        self.clean(index, range(self.banks))

    def forwarded(self, index, cycle):
        last = self.last_update.get(index)
        return last is not None and 0 < cycle - last <= WINDOW

    def distance(self, index, cycle):
        last = self.last_update.get(index)
        return None if last is None else cycle - last

    # keys
    def beat(self, cycle, keys):
        """Apply the metered keys of the beat accepted in cycle, lane 0 first; returns
        the outcome of every lane and the reports expected from their reads."""
        outcomes = []
        reports = []
        lane0_index = None
        lane0_row = None
        for lane, key in enumerate(keys):
            if key is None or not key.valid or not key.metered:
                outcomes.append(Outcome(metered=False))
                continue
            index = self.index(key.rule_id)
            distance = self.distance(index, cycle)
            before_lane = self.last_lane.get(index, -1)
            paired = lane == 1 and lane0_index == index
            failed = False
            checked = index not in self.unknown
            if paired:
                source = "pair"
                row = lane0_row
                distance = 0
                before_lane = 0
            elif self.forwarded(index, cycle):
                source = "forwarded"
                row = self.row(index)
            else:
                source = "memory"
                row = self.row(index)
                banks = self.reader_banks(lane)
                for bank in banks:
                    error = self.errors.get((bank, index))
                    if error is None:
                        continue
                    self.read_before.add((bank, index))
                    if error == "double":
                        failed = True
                    elif self.lanes > 1:
                        other = banks[1] if bank == banks[0] else banks[0]
                        age = self.versions.get((bank, index), 0) - self.versions.get((other, index), 0)
                        place = "equal" if age == 0 else "older" if age < 0 else "newer"
                        spot = "tag" if self.positions.get((bank, index)) == "tag" else "other"
                        self.event(f"{place}_{spot}")
                    self.event("key_failed" if error == "double" else "key_corrected")
                    reports.append(
                        Report(
                            bank,
                            index,
                            error == "double",
                            False,
                            cycle,
                            cycle,
                            optional=error == "maybe" or not checked,
                            tag=f"key accepted {cycle} lane {lane}",
                        )
                    )
            self.stats[source] += 1
            if failed:
                self.stats["failed"] += 1
                outcome = Outcome(True, uncorrectable=True, checked=checked)
                new_row = FULL
            else:
                profile = self.settings.profile(key.rate_class, cycle)
                peak, commit = self.settings.clocks(key.rate_class, cycle)
                color, new_row = apply_key(row, key.rate_class, key.length, peak, commit, profile)
                drop = color == RED and profile.red_drop
                outcome = Outcome(True, color, drop, False, checked)
            outcome.source = source
            outcome.distance = distance if distance is not None else 1 << 20
            outcome.before_lane = before_lane
            outcomes.append(outcome)
            self.rows[index] = new_row
            self.last_update[index] = cycle
            self.last_lane[index] = lane
            if lane == 0:
                lane0_index = index
                lane0_row = new_row

            # lane 0 leaves the write to lane 1 when both meter the same row
            lane1 = keys[1] if len(keys) > 1 and lane == 0 else None
            suppressed = (
                lane1 is not None
                and lane1.valid
                and lane1.metered
                and self.index(lane1.rule_id) == index
            )
            if not suppressed:
                self.clean(index, self.writer_banks(lane))
            if failed and self.lanes > 1:
                recent = self.last_repair is not None and cycle - self.last_repair <= self.repair_window
                if recent:
                    self.unknown.add(index)
                    self.event("repair_busy")
                else:
                    self.event("repair")
                    self.last_repair = cycle
                    self.repairs += 1
                    self.clean_all(index)
        return outcomes, reports

    # commands
    def command(self, cycle, op, index, row=None, injection=None, position="data"):
        """A command executed in the loop stage position of a key accepted in cycle.
        injection is (bank, kind) for a write or reset that takes an armed one."""
        checked = index not in self.unknown
        forwarded = self.forwarded(index, cycle)
        result = CommandResult(self.row(index), False, checked, forwarded)
        if op == READ:
            if not forwarded:
                double = False
                for bank in range(self.banks):
                    error = self.errors.get((bank, index))
                    if error is None:
                        continue
                    double |= error == "double"
                    result.reports.append(
                        Report(
                            bank,
                            index,
                            error == "double",
                            True,
                            cycle,
                            cycle,
                            optional=error == "maybe" or not checked,
                            tag=f"read command at {cycle}",
                        )
                    )
                if double:
                    result.uncorrectable = True
                    result.row = FULL
                    self.rows[index] = FULL
                    self.clean_all(index)
                else:
                    # whether a read writes a corrected row back is not specified
                    for bank in range(self.banks):
                        if self.errors.get((bank, index)) == "single":
                            self.errors[(bank, index)] = "maybe"
        else:
            self.rows[index] = row if op == WRITE else FULL
            self.clean_all(index)
            self.unknown.discard(index)
            if injection is not None:
                bank, kind = injection
                self.errors[(bank, index)] = kind
                self.positions[(bank, index)] = position
        self.last_update[index] = cycle
        self.last_lane[index] = -1
        return result

    # sweep
    def sweep_report(self, bank, index, uncorrectable):
        """A report of the sweep; returns an error text or None."""
        error = self.errors.get((bank, index))
        if index in self.unknown:
            return None
        if error is None:
            return f"sweep reported bank {bank} row {index}, which holds no error"
        if uncorrectable != (error == "double"):
            return f"sweep reported bank {bank} row {index} uncorrectable={uncorrectable}, holds {error}"
        return None

    def sweep_step(self, index, uncorrectable):
        if uncorrectable:
            self.rows[index] = FULL
            self.unknown.discard(index)
        self.clean_all(index)

    def sweep_rebase(self, index, peak_clock, commit_clock):
        self.rows[index] = rebased(self.row(index), peak_clock, commit_clock)

    def residual_errors(self):
        return {key: kind for key, kind in self.errors.items() if kind != "maybe"}
