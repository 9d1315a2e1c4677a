"""Reference model of the image port, region table, bounds writes and commits."""

from dataclasses import dataclass, field

FREE, ACTIVE, DRAINING, RETIRING = 0, 1, 2, 3
STATE_NAMES = {FREE: "FREE", ACTIVE: "ACTIVE", DRAINING: "DRAINING", RETIRING: "RETIRING"}

OKAY, SLVERR, DECERR = 0, 2, 3

COMMIT_OK = 0
COMMIT_NOT_ARMED = 1
COMMIT_REGION_BUSY = 2
COMMIT_ROWS_PENDING = 3
COMMIT_BAD_PROFILE = 4
COMMIT_BAD_MASK = 5
COMMIT_ROUTE_CONFLICT = 6
COMMIT_BAD_TABLE = 7

MEM_CUT0, MEM_CUT1, MEM_SPLIT0, MEM_LEAF, MEM_ACTION = 0, 1, 2, 8, 9
RANGES = 10
MAX_TREES = 4
TREE_MEMS = 16
ACTION_INDEX = MAX_TREES * TREE_MEMS
LOCAL_LEAF0 = 8

BEAT_BITS = 128
CUT_DATA_W = 46
SPLIT_DATA_W = 483
LEAF_DATA_W = 500
ACTION_DATA_W = 29
ACTION_WORDS = 4
EPOCH_MASK = 0xFF
BOUNDS_EMPTY = (1, 0)


def epoch_older(a, b):
    return ((a - b) & EPOCH_MASK) >= 0x80


def four_beat(mem):
    return MEM_SPLIT0 <= mem <= MEM_LEAF


def pack_row(mem, beats):
    """Memory row from its beats, beat 0 lowest."""
    if mem == MEM_ACTION:
        value = 0
        for word in range(ACTION_WORDS):
            value |= ((beats[0] >> (32 * word)) & ((1 << ACTION_DATA_W) - 1)) << (ACTION_DATA_W * word)
        return value
    width = CUT_DATA_W if mem < MEM_SPLIT0 else SPLIT_DATA_W if mem < MEM_LEAF else LEAF_DATA_W
    value = 0
    for index, beat in enumerate(beats):
        value |= beat << (BEAT_BITS * index)
    return value & ((1 << width) - 1)


class CheckError(AssertionError):
    pass


@dataclass
class Region:
    state: int = FREE
    bounds: list = field(default_factory=lambda: [BOUNDS_EMPTY] * RANGES)
    pending: int = 0
    epoch: int = 0


@dataclass
class Burst:
    awid: int
    addr: int
    length: int
    cycle: int
    resp: int
    pipeline: int = 0
    region: int = 0
    mem: int = 0
    rows: list = field(default_factory=list)
    beats_seen: int = 0
    row_beats: list = field(default_factory=list)
    row_bad: bool = False
    strobe_error: bool = False
    unlanded: int = 0

    @property
    def beats(self):
        return self.length + 1

    def final_resp(self):
        if self.resp != OKAY:
            return self.resp
        return SLVERR if self.strobe_error else OKAY


@dataclass
class Commit:
    """A commit with the descriptor states it is checked against: the profile's trees, with a
    route commit's table in place of the last pipeline's tree."""
    profile: int
    mask: int
    spill: bool
    cycle: int
    descriptors: list
    route: bool = False
    table: int = 0
    route_enabled: bool = False
    response_cycle: int = -1


class UpdateModel:
    def __init__(self, profiles, trees, leaf_size, rules, regions, route_tables):
        self.profiles = profiles
        self.route_tables = route_tables
        self.trees = trees
        self.leaf_size = leaf_size
        self.rules = rules
        self.regions = regions
        share = rules // (1 << (trees - 1).bit_length())
        split = share // 8
        self.depth = [share, 2 * share] + [split] * 6 + [2 * share // leaf_size, 2 * rules // 4]
        self.reset()

    def reset(self):
        self.table = [[Region() for _ in range(self.regions)] for _ in range(self.trees)]
        self.epoch = 0
        self.bursts = []
        self.expected_rows = {}
        self.commit = None
        self.apply_due = None
        self.drain_events = []
        self.snap = None
        self.bounds_request = None
        self.free_next = []
        self.commit_log = []
        self.held_since = None

    # region state as seen by events of the current cycle
    def region(self, pipeline, region):
        return self.table[pipeline][region]

    def mapped(self, mem, pipeline, region):
        return mem <= MEM_ACTION and pipeline < self.trees and region < self.regions

    def take_snapshot(self):
        self.snap = [[(r.state, r.pending) for r in row] for row in self.table]

    # cycle start: changes that became visible in this cycle
    def begin_cycle(self, cycle):
        for pipeline, region in self.free_next:
            self.table[pipeline][region].state = FREE
        self.free_next = []
        if self.apply_due is not None and cycle == self.apply_due[0]:
            epoch = self.apply_due[1]
            for row in self.table:
                for region in row:
                    if region.state == RETIRING:
                        region.state = DRAINING
                        region.epoch = epoch
            self.apply_due = None

    # commit
    def commit_request(self, profile, mask, spill, cycle, descriptors, route=False, table=0,
                       route_enabled=False):
        if self.commit is not None:
            raise CheckError("a second commit was issued while one is in flight")
        self.commit = Commit(profile, mask, spill, cycle, [dict(d) for d in descriptors],
                             bool(route), table, bool(route_enabled))

    def named_trees(self, commit):
        """Pipelines whose descriptors a commit makes current; a route table is in the last."""
        if commit.route:
            return [self.trees - 1]
        return [t for t in range(self.trees) if commit.mask >> t & 1]

    def commit_response(self, code, cycle):
        """Checks the response against the state of the cycle before it and applies it."""
        if self.commit is None:
            raise CheckError(f"commit response without a request at cycle {cycle}")
        commit = self.commit
        self.commit = None
        if cycle - commit.cycle > 6:
            raise CheckError(f"commit response {cycle - commit.cycle} cycles after the request")
        commit.response_cycle = cycle
        expected = self.evaluate(commit)
        if code != expected:
            what = (f"route table {commit.table}" if commit.route else
                    f"profile {commit.profile} mask {commit.mask:#x} spill {commit.spill}")
            raise CheckError(f"commit of {what}: code {code}, expected {expected} at cycle {cycle}")
        self.commit_log.append((cycle, code))
        if code != COMMIT_OK:
            return None
        self.epoch = (self.epoch + 1) & EPOCH_MASK
        for tree in self.named_trees(commit):
            desc = commit.descriptors[tree]
            new = desc["shadow_region"] if desc["shadow_valid"] else None
            old = desc["active_region"] if desc["active_valid"] else None
            if old is not None and old != new:
                if self.table[tree][old].state != ACTIVE:
                    raise CheckError(f"retired region {tree}/{old} was not active")
                self.table[tree][old].state = RETIRING
            if new is not None:
                self.table[tree][new].state = ACTIVE
        self.apply_due = (cycle + 2, self.epoch)
        return {"profile": commit.profile, "mask": commit.mask, "spill": commit.spill,
                "route": int(commit.route), "table": commit.table, "epoch": self.epoch}

    def evaluate(self, commit):
        if commit.route:
            if commit.table >= self.route_tables:
                return COMMIT_BAD_TABLE
        else:
            if commit.profile >= self.profiles:
                return COMMIT_BAD_PROFILE
            if commit.mask >> self.trees or (commit.mask == 0 and not commit.spill):
                return COMMIT_BAD_MASK
        masked = self.named_trees(commit)
        if any(not commit.descriptors[t]["armed"] for t in masked):
            return COMMIT_NOT_ARMED
        named = [(t, commit.descriptors[t]["shadow_region"]) for t in masked
                 if commit.descriptors[t]["shadow_valid"]]
        for tree, region in named:
            desc = commit.descriptors[tree]
            current = desc["active_valid"] and desc["active_region"] == region
            if region >= self.regions or (self.snap[tree][region][0] != FREE and not current):
                return COMMIT_REGION_BUSY
        for tree, region in named:
            if self.snap[tree][region][1] != 0:
                return COMMIT_ROWS_PENDING
        if self.held_since is not None:
            cycle, target = self.held_since
            if cycle <= commit.response_cycle - 2 and target in named:
                return COMMIT_ROWS_PENDING
        # a routing profile may not make a valid descriptor of the last pipeline current
        if not commit.route and commit.route_enabled:
            last = commit.descriptors[self.trees - 1]
            valid = last["shadow_valid"] if commit.mask >> (self.trees - 1) & 1 else \
                last["active_valid"]
            if valid:
                return COMMIT_ROUTE_CONFLICT
        return COMMIT_OK

    # bounds writes
    def bounds_write(self, pipeline, region, mem, first, last, cycle):
        if self.bounds_request is not None:
            raise CheckError("a second bounds write was issued while one is in flight")
        self.bounds_request = (pipeline, region, mem, first, last, cycle)

    def bounds_done(self, ok, cycle):
        if self.bounds_request is None:
            raise CheckError(f"bounds done without a request at cycle {cycle}")
        pipeline, region, mem, first, last, start = self.bounds_request
        self.bounds_request = None
        if cycle - start > 4:
            raise CheckError(f"bounds write took {cycle - start} cycles")
        expected = self.bounds_allowed(pipeline, region, mem, first, last)
        if ok != expected:
            raise CheckError(f"bounds write {pipeline}/{region} mem {mem} [{first}, {last}]:"
                             f" ok {ok}, expected {expected}")
        if expected:
            self.table[pipeline][region].bounds[mem] = (first, last)
        return expected

    def bounds_allowed(self, pipeline, region, mem, first, last):
        if not self.mapped(mem, pipeline, region):
            return False
        state, pending = self.snap[pipeline][region]
        if state != FREE or pending != 0:
            return False
        if first > last:
            return True
        if last >= self.depth[mem]:
            return False
        pipelines = range(self.trees) if mem == MEM_ACTION else [pipeline]
        for other_pipeline in pipelines:
            for other in range(self.regions):
                if (other_pipeline, other) == (pipeline, region):
                    continue
                low, high = self.table[other_pipeline][other].bounds[mem]
                if low <= high and first <= high and low <= last:
                    return False
        return True

    # image writes
    @staticmethod
    def malformed(addr, length, size, burst_type):
        mem, offset = addr >> 36 & 0xF, addr & ((1 << 27) - 1)
        bad = size != 4 or burst_type != 1
        if four_beat(mem):
            return bad or offset % 64 != 0 or (length + 1) % 4 != 0
        return bad or offset % 16 != 0

    # an address held since an earlier cycle holds its region pending for commits until its
    # handshake, also in the cycles after the region turns FREE
    def note_held(self, addr, cycle):
        if self.held_since is None:
            self.held_since = (cycle, (addr >> 34 & 3, addr >> 27 & 0x7F))

    def held(self, addr, length, size, burst_type):
        mem, pipeline, region = addr >> 36 & 0xF, addr >> 34 & 3, addr >> 27 & 0x7F
        if not self.mapped(mem, pipeline, region) or self.malformed(addr, length, size, burst_type):
            return False
        return self.table[pipeline][region].state in (DRAINING, RETIRING)

    def aw_handshake(self, awid, addr, length, size, burst_type, cycle):
        self.held_since = None
        mem, pipeline, region = addr >> 36 & 0xF, addr >> 34 & 3, addr >> 27 & 0x7F
        offset = addr & ((1 << 27) - 1)
        burst = Burst(awid, addr, length, cycle, OKAY, pipeline, region, mem)
        if not self.mapped(mem, pipeline, region):
            burst.resp = DECERR
        elif self.malformed(addr, length, size, burst_type):
            burst.resp = SLVERR
        else:
            state = self.table[pipeline][region].state
            if state in (DRAINING, RETIRING):
                raise CheckError(f"burst to {STATE_NAMES[state]} region {pipeline}/{region} accepted"
                                 f" at cycle {cycle}")
            four = four_beat(mem)
            beats = length + 1
            first = offset >> (6 if four else 4)
            count = beats // 4 if four else beats
            low, high = self.table[pipeline][region].bounds[mem]
            if mem == MEM_LEAF:
                first_row, last_row = first // self.leaf_size, (first + count - 1) // self.leaf_size
            else:
                first_row, last_row = first, first + count - 1
            inside = low <= first_row and last_row <= high
            if state == ACTIVE or not inside:
                burst.resp = SLVERR
            else:
                for index in range(first, first + count):
                    if mem == MEM_LEAF:
                        target = pipeline * TREE_MEMS + LOCAL_LEAF0 + index % self.leaf_size
                        burst.rows.append((target, index // self.leaf_size))
                    elif mem == MEM_ACTION:
                        burst.rows.append((ACTION_INDEX, index))
                    else:
                        burst.rows.append((pipeline * TREE_MEMS + mem, index))
                burst.unlanded = count
                self.table[pipeline][region].pending += count
        self.bursts.append(burst)
        return burst

    def w_beat(self, data, strobe, last, cycle):
        burst = next((b for b in self.bursts if b.beats_seen < b.beats), None)
        if burst is None:
            raise CheckError(f"write beat without an accepted address at cycle {cycle}")
        burst.beats_seen += 1
        if last != (burst.beats_seen == burst.beats):
            raise CheckError("testbench drove WLAST wrongly")
        if burst.resp != OKAY:
            return None
        burst.row_beats.append(data)
        burst.row_bad |= strobe != (1 << 16) - 1
        per_row = 4 if four_beat(burst.mem) else 1
        if len(burst.row_beats) < per_row:
            return None
        row_index = (burst.beats_seen // per_row) - 1
        target, row = burst.rows[row_index]
        beats = burst.row_beats
        bad = burst.row_bad
        burst.row_beats = []
        burst.row_bad = False
        if bad:
            burst.strobe_error = True
            burst.unlanded -= 1
            self.table[burst.pipeline][burst.region].pending -= 1
            return None
        self.expected_rows.setdefault(target, []).append((row, pack_row(burst.mem, beats), burst))
        return target, row

    def landing(self, target, row, data, cycle):
        """Checks a row written to its memory; its counts move only once the report is counted."""
        queue = self.expected_rows.get(target, [])
        if not queue:
            raise CheckError(f"unexpected write to memory {target} row {row} at cycle {cycle}")
        want_row, want_data, burst = queue.pop(0)
        if row != want_row or data != want_data:
            raise CheckError(f"memory {target}: row {row} data {data:#x}, expected row {want_row}"
                             f" data {want_data:#x} at cycle {cycle}")
        region = self.table[burst.pipeline][burst.region]
        if region.state != FREE:
            raise CheckError(f"row landed in {STATE_NAMES[region.state]} region"
                             f" {burst.pipeline}/{burst.region} at cycle {cycle}")
        return burst

    def counted(self, burst, cycle):
        region = self.table[burst.pipeline][burst.region]
        if region.state != FREE:
            raise CheckError(f"row counted in {STATE_NAMES[region.state]} region"
                             f" {burst.pipeline}/{burst.region} at cycle {cycle}")
        region.pending -= 1
        burst.unlanded -= 1

    def b_response(self, bid, resp, cycle):
        if not self.bursts:
            raise CheckError(f"write response without a burst at cycle {cycle}")
        burst = self.bursts[0]
        if burst.beats_seen != burst.beats or burst.unlanded != 0:
            raise CheckError(f"write response at cycle {cycle} before burst {burst.addr:#x} finished"
                             f" ({burst.beats_seen}/{burst.beats} beats, {burst.unlanded} rows"
                             f" not counted landed)")
        if bid != burst.awid or resp != burst.final_resp():
            raise CheckError(f"write response id {bid} resp {resp}, expected id {burst.awid}"
                             f" resp {burst.final_resp()} for {burst.addr:#x} at cycle {cycle}")
        self.bursts.pop(0)
        return burst

    # reclaim
    def drain_step(self, root_epoch, busy, oldest):
        for pipeline, row in enumerate(self.table):
            for index, region in enumerate(row):
                if region.state != DRAINING:
                    continue
                if epoch_older(root_epoch, region.epoch):
                    continue
                if busy and epoch_older(oldest, region.epoch):
                    continue
                self.free_next.append((pipeline, index))

    # register read of one region
    def read(self, pipeline, region, mem):
        if not (pipeline < self.trees and region < self.regions):
            return FREE, (0, 0), 0
        entry = self.table[pipeline][region]
        state = DRAINING if entry.state == RETIRING else entry.state
        bounds = entry.bounds[mem] if mem <= MEM_ACTION else (0, 0)
        return state, bounds, entry.pending

    def outstanding(self):
        return len(self.bursts)
