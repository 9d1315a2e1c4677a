from collections import deque
from dataclasses import dataclass, field

from skmodel import regs
from skmodel.fields import (
    LEVEL_CUT0,
    LEVEL_CUT1,
    LEVEL_LEAF,
    NEXT_HOP_MAX,
    SPILL_STAGE_WORDS,
    TARGET_ACTION,
    TARGET_BEATS,
    TARGET_LEAF,
    Action,
    Descriptor,
    Key,
    Result,
    RouteSelect,
    Rule,
    SpillEntry,
    sideband_reserved,
    spill_from_stage_words,
)
from skmodel.meter import BURST_MAX, COLOR_NAMES, PROFILES, RATE_MAX, RED, MeterProfile, MeterRow
from skmodel.metering import COMMAND_PLACE, FAIL, MEMORY_ID_METER, OP_READ, OP_WRITE, Open, Outcomes
from skmodel.refmodel import LATENCY, ModelError, RefModel

from . import coverage
from .axi_agents import DECERR, OKAY, SLVERR
from .clocking import cycle_now
from .failure import port_error
from .key_agent import LANE_MALFORMED

REGION_FREE = 0
REGION_ACTIVE = 1
REGION_DRAINING = 2
UNSURE = -1

AWSIZE_BEAT = 4
AWBURST_INCR = 1
FULL_STROBE = 0xFFFF
IMAGE_TARGETS = 10
BEAT_BYTES = 16
ROUTE_FORM = 1 << 31
PROFILE_SLOTS = 64

METER_FIRST = 0x0700
METER_LAST = 0x09FF
METER_STRIDE = 32
# staged profile registers by offset within a profile's block, then the clocks
METER_STAGED = {0x00: "peak_rate", 0x04: "commit_rate", 0x08: "peak_burst", 0x0C: "commit_burst", 0x10: "red_drop"}
METER_FIELD_MASKS = {
    "peak_rate": RATE_MAX, "commit_rate": RATE_MAX, "peak_burst": BURST_MAX, "commit_burst": BURST_MAX, "red_drop": 1,
}
METER_CLOCKS = (0x14, 0x18)
METER_APPLY_SPACING = 40
METER_APPLY_LIMIT = 48
METER_COMMAND_LIMIT = 64
# the meter rows are initialized within RULES + 16 cycles of the end of reset
METER_INIT_SLACK = 16
CLASS_MASK = 0xF
FINISH_MASK = 0xFFFFFFFF


@dataclass
class MeterCommandCheck:
    """A METER_CMD seen on the control port, with what the model allows it to
    return; ``number`` is None for a refused command."""

    record: object
    op: int
    rule_id: int
    number: int | None = None
    outcomes: Outcomes = field(default_factory=lambda: Outcomes(()))
    open: bool = False


@dataclass
class CommitCheck:
    """One commit seen on the control port. ``table`` is set for the route form."""

    record: object
    profile: int
    mask: int
    spill: bool
    allowed: set = field(default_factory=set)
    table: int | None = None
    sampled: bool = False


class Reference:
    """Follows the control and image ports and feeds every accepted change into the
    reference model at the cycle it takes effect.

    Where the block may answer either way (a region that may still be draining, rows
    that may still be pending), both answers are accepted and the model follows the block.
    """

    def __init__(self, parameters):
        self.parameters = parameters
        self.profiles = parameters["PROFILES"]
        self.trees = parameters["TREES"]
        self.regions = parameters["REGIONS"]
        self.route_tables = parameters["ROUTE_TABLES"]
        self.lanes = parameters.get("LANES", 1)
        self.last = self.trees - 1
        self.model = RefModel(
            profiles=self.profiles,
            trees=self.trees,
            leaf_size=parameters["LEAF_SIZE"],
            rules=parameters["RULES"],
            spill=parameters["SPILL"],
            regions=self.regions,
            route_tables=self.route_tables,
            lanes=self.lanes,
        )
        self.geometry = self.model.geometry
        self.errors = []
        self.commits = []
        self.image_bursts = None
        self.reset(0)

    def reset(self, cycle):
        self.model.reset(cycle)
        self.desc_data = [0, 0]
        self.armed = {}
        self.current = {}
        self.route_armed = {}
        self.route_current = {}
        self.active = {}
        self.spill_stage = [0] * SPILL_STAGE_WORDS
        self.select = (0, 0, 0)
        self.bounds = {}
        self.images = {}
        self.thresholds = {}
        self.wildcard_ids = {}
        self.reset_cycle = cycle
        self.beats = deque()
        self.evaluated = cycle - 1
        self.meter_staged = [dict.fromkeys(METER_FIELD_MASKS, 0) for _ in range(PROFILES)]
        # METER_CLASS, METER_PEAK_FINISH and METER_COMMIT_FINISH, None where a read left them open
        self.meter_fields = [0, 0, 0]
        self.meter_applied = None
        self.meter_commands = []
        self.inject_positions = (0, 0)
        self.injection = None

    def error(self, text):
        port_error(self.errors, text)

    # key and result words

    def decode_key(self, tdata):
        return Key.from_int(tdata)

    def decode_result(self, tdata, tuser):
        """The fields of a result beat, TUSER's reserved bits included."""
        values = Result.from_int(tdata, tuser).to_dict()
        values["sideband_reserved"] = sideband_reserved(tuser)
        return values

    def key_accepted(self, accept):
        """An accepted beat that carries a key. Beats are metered in acceptance
        order, each only once every meter command ordered before it is known."""
        if accept.empty:
            return
        self.beats.append(accept)
        self.model.meters.key_cycle(accept.cycle)

    def evaluate_until(self, cycle):
        """Results of every beat accepted in or before ``cycle``, in key order."""
        while self.beats and self.beats[0].cycle <= cycle:
            self._evaluate(self.beats.popleft())
        self.evaluated = max(self.evaluated, cycle)

    def settled(self):
        """Evaluates the beats that no meter command can still come before,
        those accepted 40 cycles ago or earlier."""
        self.evaluate_until(cycle_now() - COMMAND_PLACE)

    def _evaluate(self, accept):
        lanes = [None] * self.lanes
        for item in accept.lanes:
            lanes[item.lane] = (item.key, item.kind == LANE_MALFORMED)
        results = self.model.beat(accept.cycle, lanes, choices=True)
        outcomes = self.model.meter_outcomes
        self.sample_meters(accept.cycle, outcomes)
        for item in accept.lanes:
            result = results[item.lane]
            if isinstance(result, tuple):
                # the block's result picks one of these, see observe
                item.choices = result
                item.open = outcomes[item.lane][2]
                item.expected = [_values(choice) for choice in result]
                continue
            self._count(item, accept.cycle, result)
            item.expected = _values(result)
        for conflict in self.model.meters.conflicts:
            self.error(conflict)
        self.model.meters.conflicts.clear()

    def _count(self, item, cycle, result):
        key = item.key
        self.model.statistics.count(result, key.frame_length, item.lane)
        self.sample_corners(key, result)
        self.sample_depth(key, cycle)
        self.sample_route(key, cycle, result)
        if result.err_bad_key:
            coverage.sample_result_kind("err_bad_key")
        elif result.err_uncorrectable:
            coverage.sample_result_kind("err_uncorrectable")
        elif result.spill_hit:
            coverage.sample_result_kind("spill_hit")
        else:
            coverage.sample_result_kind("hit" if result.hit else "miss")

    def expected(self, item):
        """Expected fields of one lane of an accepted beat, or a list of the
        fields it may have where the specification leaves its meter open (see
        ``observe``)."""
        if not hasattr(item, "expected"):
            self.evaluate_until(item.cycle)
        if not hasattr(item, "expected"):
            raise ModelError(f"no result for a key accepted in cycle {item.cycle}, which the reference never saw")
        return item.expected

    def observe(self, item, values):
        """The block gave ``values``, one of the results ``expected`` listed for
        this lane, which narrows the model's open meter states."""
        result = item.choices[item.expected.index(values)]
        try:
            self.model.meter_observe(item.open, result)
        except ModelError as error:
            self.error(f"key accepted in cycle {item.cycle}: {error}")
        self._count(item, item.cycle, result)
        self.sample_meters(item.cycle, {item.lane: (None, result.action.rate_class, _outcome(result))})
        item.expected = values

    def sample_meters(self, cycle, outcomes):
        for _, rate_class, outcome in outcomes.values():
            if isinstance(outcome, Open):
                continue
            if outcome == FAIL:
                coverage.sample_meter_result("failed")
                continue
            kind = COLOR_NAMES[outcome]
            if outcome == RED and self.model.meters.profile(rate_class, cycle).red_drop:
                kind = "red_dropped"
            coverage.sample_meter_result(kind)
        if len({meter for meter, _, _ in outcomes.values()}) == 1 < len(outcomes):
            coverage.sample_meter_same_meter("both_lanes")

    def sample_route(self, key, cycle, result):
        if result.err_bad_key or result.err_uncorrectable:
            return
        if self.model.route_table(key, cycle) is None:
            return
        family = "ipv4" if key.ipv4 else "ipv6"
        coverage.sample_route_result(("route_hit_" if result.route_hit else "route_miss_") + family)
        if not result.route_hit:
            return
        walked = self.model.route_walk(key, cycle)
        if walked is None:
            return
        nodes = [level for level in walked.levels if level != LEVEL_LEAF]
        if any(level > LEVEL_CUT1 for level in nodes):
            coverage.sample_route_walk("splits")
        elif nodes:
            coverage.sample_route_walk("cuts_only")

    def sample_corners(self, key, result):
        coverage.sample_key_family(key.ipv4)
        if 0 in (key.src_port, key.dst_port):
            coverage.sample_corner("port_0")
        if 0xFFFF in (key.src_port, key.dst_port):
            coverage.sample_corner("port_65535")
        for code, values in self.thresholds.items():
            if key.field_value(code) in values:
                coverage.sample_corner("split_threshold")
                break
        if result.hit and result.rule_id in self.wildcard_ids.get(key.profile, ()):
            coverage.sample_corner("full_wildcard")

    def sample_depth(self, key, cycle):
        for pipeline, walked in self.model.walks(key, cycle).items():
            level = walked.deepest
            if level is not None:
                coverage.sample_tree_depth(pipeline, coverage.TREE_LEVELS[level - LEVEL_CUT0])

    # images

    def image_written(self, image):
        self.images[(image.pipeline, image.region)] = image
        for code, value in image.thresholds:
            self.thresholds.setdefault(code, set()).add(value)

    # regions

    def region_state(self, pipeline, region, cycle):
        """FREE, ACTIVE, or UNSURE inside the drain window after a retirement."""
        for start, end in self.active.get((pipeline, region), ()):
            if start <= cycle and (end is None or cycle < end):
                return REGION_ACTIVE
            if end is not None and end <= cycle < end + LATENCY:
                return UNSURE
        return REGION_FREE

    def _activate(self, pipeline, region, cycle):
        self.active.setdefault((pipeline, region), []).append([cycle, None])

    def _retire(self, pipeline, region, cycle):
        for interval in self.active.get((pipeline, region), ()):
            if interval[1] is None:
                interval[1] = cycle

    def _owner_count(self, pipeline, region):
        count = sum(
            1
            for (profile, tree), descriptor in self.current.items()
            if tree == pipeline and descriptor.valid and descriptor.region == region
        )
        if pipeline == self.last:
            count += sum(
                1
                for descriptor in self.route_current.values()
                if descriptor.valid and descriptor.region == region
            )
        return count

    def _maybe_pending(self, pipeline, region, first, last):
        """True if an accepted image burst to the region may have rows unwritten in [first, last]."""
        for burst in self.image_bursts or ():
            _, burst_pipeline, burst_region, _ = split_image_address(burst.address)
            if (burst_pipeline, burst_region) != (pipeline, region):
                continue
            if burst.discarded or burst.resp not in (-1, OKAY, SLVERR):
                continue
            if burst.aw_cycle > last:
                continue
            if burst.b_cycle < 0 or burst.b_cycle >= first:
                return True
        return False

    # control port

    def csr_write(self, record):
        address = record.address
        data = record.data
        okay = record.resp == OKAY
        if record.strobe != 0xF:
            if okay:
                self.error(
                    f"cycle {record.b_cycle}: write to {address:#06x} with strobe "
                    f"{record.strobe:#x} answered OKAY"
                )
            return
        if address == regs.COMMIT:
            if data & ROUTE_FORM:
                self._route_commit(record)
            else:
                self._commit(record)
            return
        if self._route_register(record):
            return
        if METER_FIRST <= address & ~3 <= METER_LAST:
            self._meter_register(record)
            return
        if address == regs.INJECT_POS and okay:
            self.inject_positions = (data & 0x3FF, data >> 16 & 0x3FF)
        elif address == regs.INJECT and okay:
            if data >> 31:
                positions = self.inject_positions if data >> 16 & 1 else self.inject_positions[:1]
                self.injection = (data & 0x7F, positions)
            else:
                self.injection = None
        if address == regs.REGION_BOUNDS and not okay:
            self._bounds(record)
            return
        if address == regs.SPILL_LOAD and not okay:
            entry, owner = data & 0x3F, data >> 8 & 0x3F
            bank = self.model.spill_bank
            if entry < bank.size and owner < self.profiles:
                if bank.state(entry, record.aw_cycle) == "FREE":
                    self.error(
                        f"cycle {record.b_cycle}: SPILL_LOAD {data:#x} of a FREE entry refused"
                    )
            return
        if not okay:
            return
        if address == regs.DESC_DATA0:
            self.desc_data[0] = data
        elif address == regs.DESC_DATA1:
            self.desc_data[1] = data & 0x3FFFFF
        elif address == regs.DESC_WRITE and data & ROUTE_FORM:
            self.route_armed[data >> 24 & 0xF] = Descriptor.from_int(
                self.desc_data[0] | self.desc_data[1] << 32
            )
        elif address == regs.DESC_WRITE:
            profile, tree = data & 0x3F, data >> 8 & 0x3
            if profile >= self.profiles or tree >= self.trees:
                self.error(
                    f"cycle {record.b_cycle}: DESC_WRITE {data:#x} out of range answered OKAY"
                )
                return
            word = self.desc_data[0] | self.desc_data[1] << 32
            self.armed[(profile, tree)] = Descriptor.from_int(word)
        elif address == regs.REGION_SELECT:
            self.select = (data & 0x7F, data >> 8 & 0x3, data >> 12 & 0xF)
        elif address == regs.REGION_BOUNDS:
            self._bounds(record)
        elif regs.SPILL_STAGE(0) <= address <= regs.SPILL_STAGE(15):
            self.spill_stage[(address - regs.SPILL_STAGE(0)) // 4] = data
        elif address == regs.SPILL_LOAD:
            self._spill_load(record)
        elif address == regs.SPILL_DISARM:
            self.model.spill_bank.disarm(data & 0x3F)
        elif regs.DEFAULT_ACTION(0) <= address <= regs.DEFAULT_ACTION(63):
            profile = (address - regs.DEFAULT_ACTION(0)) // 4
            if profile < self.profiles:
                self.model.stage_default_action(profile, Action.from_int(data & 0x1FFFFFFF))
        elif address == regs.FAIL_ACTION:
            self.model.set_fail_action(Action.from_int(data & 0x1FFFFFFF), record.b_cycle)

    def _route_register(self, record):
        """Route writes: the select and next hops, and the route form of
        DESC_WRITE, with every refusal checked both ways. False for any other
        address."""
        address, data = record.address, record.data
        okay = record.resp == OKAY
        if regs.ROUTE_SELECT(0) <= address <= regs.ROUTE_SELECT(PROFILE_SLOTS - 1):
            profile = (address - regs.ROUTE_SELECT(0)) // 4
            select = RouteSelect.from_int(data)
            tables = [select.table(True), select.table(False)]
            refused = profile >= self.profiles or any(
                table is not None and table >= self.route_tables for table in tables
            )
            self._expect_refusal(record, "ROUTE_SELECT", refused)
            if okay and not refused:
                self.model.stage_route_select(profile, select=select)
            return True
        if regs.DEFAULT_NEXT_HOP(0) <= address <= regs.DEFAULT_NEXT_HOP(PROFILE_SLOTS - 1):
            profile = (address - regs.DEFAULT_NEXT_HOP(0)) // 4
            self._expect_refusal(record, "DEFAULT_NEXT_HOP", profile >= self.profiles)
            if okay and profile < self.profiles:
                self.model.stage_default_next_hop(profile, data & NEXT_HOP_MAX)
            return True
        if address == regs.FAIL_NEXT_HOP:
            self._expect_refusal(record, "FAIL_NEXT_HOP", False)
            if okay:
                self.model.set_fail_next_hop(data & NEXT_HOP_MAX, record.b_cycle)
            return True
        if address == regs.DESC_WRITE and data & ROUTE_FORM:
            self._expect_refusal(record, "DESC_WRITE", data >> 24 & 0xF >= self.route_tables)
            return not okay
        return False

    # meters

    def _meter_register(self, record):
        """Meter registers: the response of every write, and the change each
        accepted write makes, at the cycle of its B."""
        address = record.address & ~3
        data = record.data
        okay = record.resp == OKAY
        if address == regs.METER_CMD:
            self._meter_command(record)
            return
        fields = (regs.METER_CLASS, regs.METER_PEAK_FINISH, regs.METER_COMMIT_FINISH)
        if address in fields:
            self._expect_response(record, f"write to {address:#06x}", OKAY)
            if okay:
                index = fields.index(address)
                self.meter_fields[index] = data & (CLASS_MASK if index == 0 else FINISH_MASK)
            return
        if address == regs.METER_APPLY:
            self._expect_response(record, "METER_APPLY", OKAY)
            if okay:
                self._meter_apply(record)
            return
        if address == regs.METER_CONTROL:
            self._expect_response(record, "METER_CONTROL", OKAY)
            if okay:
                self.model.set_meter_sweep(data & 1, record.b_cycle)
            return
        if address == regs.METER_SWEEP:
            self._expect_response(record, "write to METER_SWEEP", SLVERR)
            return
        profile, offset = divmod(address - regs.METER_PEAK_RATE(0), METER_STRIDE)
        if 1 <= profile < PROFILES and offset in METER_STAGED:
            self._expect_response(record, f"write to {address:#06x}", OKAY)
            if okay:
                name = METER_STAGED[offset]
                staged = self.meter_staged[profile]
                staged[name] = data & METER_FIELD_MASKS[name]
                self.model.stage_meter_profile(profile, MeterProfile(**staged))
            return
        if 1 <= profile < PROFILES and offset in METER_CLOCKS:
            self._expect_response(record, f"write to {address:#06x}", SLVERR)
            return
        self._expect_response(record, f"write to {address:#06x}", DECERR)

    def _expect_response(self, record, name, expected):
        if record.resp != expected:
            self.error(
                f"cycle {record.b_cycle}: {name} {record.data:#x} answered {record.resp}, "
                f"expected {expected}"
            )

    def _meter_apply(self, record):
        if record.b_cycle - record.aw_cycle > METER_APPLY_LIMIT:
            self.error(
                f"cycle {record.b_cycle}: METER_APPLY B came {record.b_cycle - record.aw_cycle} cycles "
                f"after its handshake, more than {METER_APPLY_LIMIT}"
            )
        if self.meter_applied is not None and record.b_cycle - self.meter_applied < METER_APPLY_SPACING:
            self.error(
                f"cycle {record.b_cycle}: METER_APPLY B only {record.b_cycle - self.meter_applied} "
                f"cycles after the previous one's"
            )
        self.meter_applied = record.b_cycle
        self.model.meter_apply(record.b_cycle)

    def _meter_command(self, record):
        rule_id, op = record.data & 0x7FFF, record.data >> 16 & 0x3
        check = MeterCommandCheck(record, op, rule_id)
        self.meter_commands.append(check)
        refused = rule_id >= self.geometry.rules or op == 3
        started = max(record.aw_cycle, self.reset_cycle + self.geometry.rules + METER_INIT_SLACK)
        if record.b_cycle - started > METER_COMMAND_LIMIT:
            self.error(
                f"cycle {record.b_cycle}: METER_CMD {record.data:#x} B came "
                f"{record.b_cycle - record.aw_cycle} cycles after its handshake"
            )
        if refused:
            self._expect_response(record, "METER_CMD", SLVERR)
            return
        injection = None
        if op != OP_READ and self.injection is not None:
            memory_id, positions = self.injection
            bank = memory_id - MEMORY_ID_METER
            if 0 <= bank < self.model.meters.bank_count:
                injection = (bank, positions)
                self.injection = None
        self.evaluate_until(record.b_cycle - COMMAND_PLACE - 1)
        row = None
        if op == OP_WRITE:
            if None in self.meter_fields:
                raise ModelError(
                    f"cycle {record.b_cycle}: meter write from registers that an open read left unknown"
                )
            row = MeterRow(*self.meter_fields)
        check.number, outcomes = self.model.meter_command(record.b_cycle, op, rule_id, row, injection)
        responses = outcomes.responses()
        if record.resp not in responses:
            self.error(
                f"cycle {record.b_cycle}: METER_CMD {record.data:#x} answered {record.resp}, "
                f"expected one of {sorted(responses)}"
            )
            return
        check.outcomes = outcomes.restrict(record.resp)
        check.open = outcomes.only() is None
        if op != OP_READ:
            return
        read = check.outcomes.only()
        if read is None:
            self.meter_fields = [None, None, None]
            return
        self.meter_fields = [read[1].rate_class, read[1].peak_finish, read[1].commit_finish]
        if check.open:
            self.model.meters.observe(check.number, rule_id, read)
            check.open = False

    def meter_command_check(self, record):
        for check in reversed(self.meter_commands):
            if check.record is record:
                return check
        raise ModelError(f"no METER_CMD recorded for the write answered in cycle {record.b_cycle}")

    def meter_read_seen(self, record, row):
        """The row a read command loaded, as read back: checked against the
        model, whose open states it narrows. True when it is allowed."""
        check = self.meter_command_check(record)
        outcome = (record.resp, row)
        if not check.outcomes.allows(outcome):
            self.error(
                f"cycle {record.b_cycle}: meter read of rule {check.rule_id} gave {row}, expected "
                f"{check.outcomes}"
            )
            return False
        self.meter_fields = [row.rate_class, row.peak_finish, row.commit_finish]
        if check.open:
            self.model.meters.observe(check.number, check.rule_id, outcome)
            check.open = False
            check.outcomes = Outcomes([outcome])
        return True

    def meter_row(self, rule_id):
        """The row of a meter after every key accepted 40 cycles ago or
        earlier: after every key once results have drained."""
        self.settled()
        return self.model.meter_row(rule_id)

    def color_counts(self):
        self.settled()
        return self.model.color_counts()

    def _expect_refusal(self, record, name, refused):
        if refused and record.resp == OKAY:
            self.error(f"cycle {record.b_cycle}: {name} {record.data:#x} answered OKAY, expected SLVERR")
        elif not refused and record.resp != OKAY:
            self.error(
                f"cycle {record.b_cycle}: {name} {record.data:#x} answered {record.resp}, expected OKAY"
            )

    def bounds_refusals(self, selection, first, last, record):
        """Reasons that must refuse a bounds write, and whether one may apply."""
        region, pipeline, memory = selection
        if region >= self.regions or pipeline >= self.trees or memory >= IMAGE_TARGETS:
            return ["selection out of range"], False
        reasons = []
        if first <= last and last >= self.geometry.depth(memory):
            reasons.append(f"last row {last} past the depth")
        if first <= last:
            for (other_region, other_pipeline, other_memory), (low, high) in self.bounds.items():
                if other_memory != memory or (other_region, other_pipeline) == (region, pipeline):
                    continue
                if memory != TARGET_ACTION and other_pipeline != pipeline:
                    continue
                if low <= high and low <= last and first <= high:
                    reasons.append(f"overlaps region {other_region} of pipeline {other_pipeline}")
        state = self.region_state(pipeline, region, record.aw_cycle)
        if state == REGION_ACTIVE:
            reasons.append("region active")
        maybe = state == UNSURE or self._maybe_pending(
            pipeline, region, record.aw_cycle, record.b_cycle
        )
        return reasons, maybe

    def _bounds(self, record):
        first, last = record.data & 0xFFFF, record.data >> 16
        reasons, maybe = self.bounds_refusals(self.select, first, last, record)
        okay = record.resp == OKAY
        if okay and reasons:
            self.error(
                f"cycle {record.b_cycle}: REGION_BOUNDS {record.data:#x} for {self.select} "
                f"answered OKAY though {reasons[0]}"
            )
        elif not okay and not reasons and not maybe:
            self.error(
                f"cycle {record.b_cycle}: REGION_BOUNDS {record.data:#x} for {self.select} "
                f"refused with no reason"
            )
        if okay:
            self.bounds[self.select] = (first, last)

    def _spill_load(self, record):
        entry, owner = record.data & 0x3F, record.data >> 8 & 0x3F
        bank = self.model.spill_bank
        if entry >= bank.size or owner >= self.profiles:
            self.error(
                f"cycle {record.b_cycle}: SPILL_LOAD {record.data:#x} out of range answered OKAY"
            )
            return
        if bank.active[entry]:
            self.error(
                f"cycle {record.b_cycle}: SPILL_LOAD into active entry {entry} answered OKAY"
            )
            return
        spill = SpillEntry.from_int(spill_from_stage_words(self.spill_stage))
        bank.force_load(entry, spill.rule, spill.action, owner)

    def commit_codes(self, profile, mask, spill, record):
        """Status codes allowed for a commit, OK included when it may pass."""
        allowed = set()
        if profile >= self.profiles:
            return {regs.COMMIT_BAD_PROFILE}
        if mask >> self.trees or (mask == 0 and not spill):
            return {regs.COMMIT_BAD_MASK}
        masked = [tree for tree in range(self.trees) if mask >> tree & 1]
        if any((profile, tree) not in self.armed for tree in masked):
            return {regs.COMMIT_NOT_ARMED}
        busy = False
        for tree in masked:
            descriptor = self.armed[(profile, tree)]
            if not descriptor.valid:
                continue
            if descriptor.region >= self.regions:
                return {regs.COMMIT_REGION_BUSY}
            state = self.region_state(tree, descriptor.region, record.aw_cycle)
            later = self.region_state(tree, descriptor.region, record.b_cycle)
            current = self.current.get((profile, tree))
            same = current is not None and current.valid and current.region == descriptor.region
            if state == REGION_ACTIVE and later == REGION_ACTIVE and not same:
                return {regs.COMMIT_REGION_BUSY}
            if state != REGION_FREE or later != REGION_FREE:
                busy = True
        if busy:
            allowed.add(regs.COMMIT_REGION_BUSY)
        for tree in masked:
            descriptor = self.armed[(profile, tree)]
            if descriptor.valid and self._maybe_pending(
                tree, descriptor.region, record.aw_cycle, record.b_cycle
            ):
                allowed.add(regs.COMMIT_ROWS_PENDING)
        if self.route_conflict(profile, mask):
            allowed.add(regs.COMMIT_ROUTE_CONFLICT)
        else:
            allowed.add(regs.COMMIT_OK)
        return allowed

    def route_conflict(self, profile, mask):
        """The staged route select enables a table while the last pipeline's
        descriptor would be valid after the commit."""
        if not self.model.staged_route_select[profile].routes:
            return False
        if mask >> self.last & 1:
            descriptor = self.armed.get((profile, self.last))
        else:
            descriptor = self.current.get((profile, self.last))
        return descriptor is not None and bool(descriptor.valid)

    def route_commit_codes(self, table, record):
        """Status codes allowed for a route commit, OK included when it may pass."""
        if table >= self.route_tables:
            return {regs.COMMIT_BAD_TABLE}
        if table not in self.route_armed:
            return {regs.COMMIT_NOT_ARMED}
        descriptor = self.route_armed[table]
        allowed = {regs.COMMIT_OK}
        if not descriptor.valid:
            return allowed
        if descriptor.region >= self.regions:
            return {regs.COMMIT_REGION_BUSY}
        state = self.region_state(self.last, descriptor.region, record.aw_cycle)
        later = self.region_state(self.last, descriptor.region, record.b_cycle)
        current = self.route_current.get(table)
        same = current is not None and current.valid and current.region == descriptor.region
        if state == REGION_ACTIVE and later == REGION_ACTIVE and not same:
            return {regs.COMMIT_REGION_BUSY}
        if state != REGION_FREE or later != REGION_FREE:
            allowed.add(regs.COMMIT_REGION_BUSY)
        if self._maybe_pending(self.last, descriptor.region, record.aw_cycle, record.b_cycle):
            allowed.add(regs.COMMIT_ROWS_PENDING)
        return allowed

    def commit_code(self, record, code):
        """Checks the COMMIT_STATUS code read right after a commit against the
        codes the commit allowed, and samples the route cover points with it."""
        for check in reversed(self.commits):
            if check.record is record:
                break
        else:
            raise ModelError(f"no commit recorded for the write answered in cycle {record.b_cycle}")
        if code not in check.allowed:
            self.error(
                f"cycle {record.b_cycle}: COMMIT {record.data:#x} left code {code} in COMMIT_STATUS, "
                f"expected one of {sorted(check.allowed)}"
            )
        elif (code == regs.COMMIT_OK) != (record.resp == OKAY):
            self.error(
                f"cycle {record.b_cycle}: COMMIT {record.data:#x} answered {record.resp} "
                f"with code {code}"
            )
        elif not check.sampled:
            self._sample_commit(check, code)

    def _sample_commit(self, check, code):
        check.sampled = True
        if check.table is not None:
            coverage.sample_route_commit(coverage.route_commit_bin(code))
        elif code == regs.COMMIT_ROUTE_CONFLICT:
            coverage.sample_route_conflict("refused")

    def _commit(self, record):
        data = record.data
        profile, mask, spill = data & 0x3F, data >> 8 & 0xF, bool(data >> 16 & 1)
        check = CommitCheck(record, profile, mask, spill)
        check.allowed = self.commit_codes(profile, mask, spill, record)
        if not self._commit_response(check):
            return
        trees = {}
        for tree in range(self.trees):
            if not mask >> tree & 1:
                continue
            descriptor = self.armed.pop((profile, tree))
            previous = self.current.get((profile, tree))
            self.current[(profile, tree)] = descriptor
            if previous is not None and previous.valid:
                if not (descriptor.valid and descriptor.region == previous.region):
                    if self._owner_count(tree, previous.region) == 0:
                        self._retire(tree, previous.region, record.b_cycle)
            if descriptor.valid:
                if not (
                    previous is not None and previous.valid and previous.region == descriptor.region
                ):
                    self._activate(tree, descriptor.region, record.b_cycle)
                image = self.images.get((tree, descriptor.region))
                if image is None or image.descriptor != descriptor:
                    raise ModelError(
                        f"commit of profile {profile} names region {descriptor.region} of "
                        f"pipeline {tree}, which holds no image with that descriptor"
                    )
                trees[tree] = image
            else:
                trees[tree] = []
        version = self.model.commit(profile, record.b_cycle, trees=trees, spill_flag=spill)
        self.wildcard_ids[profile] = {
            item[2].rule_id
            for item in version.search
            if item[2] == Rule(priority=item[2].priority, rule_id=item[2].rule_id)
        }

    def _commit_response(self, check):
        """Checks the B of a commit of either form against its allowed codes;
        True when the commit took effect."""
        record = check.record
        self.commits.append(check)
        okay = record.resp == OKAY
        coverage.sample_commit_outcome("okay" if okay else "refused")
        if okay and regs.COMMIT_OK not in check.allowed:
            self.error(
                f"cycle {record.b_cycle}: COMMIT {record.data:#x} answered OKAY, expected one of "
                f"codes {sorted(check.allowed)}"
            )
            return False
        if okay:
            self._sample_commit(check, regs.COMMIT_OK)
            return True
        if check.allowed == {regs.COMMIT_OK}:
            self.error(f"cycle {record.b_cycle}: COMMIT {record.data:#x} refused, expected to pass")
        elif record.resp != SLVERR:
            self.error(f"cycle {record.b_cycle}: COMMIT {record.data:#x} answered {record.resp}")
        else:
            refusals = check.allowed - {regs.COMMIT_OK}
            if len(refusals) == 1:
                self._sample_commit(check, refusals.pop())
        return False

    def _route_commit(self, record):
        table = record.data >> 24 & 0xF
        check = CommitCheck(record, None, 0, False, table=table)
        check.allowed = self.route_commit_codes(table, record)
        if not self._commit_response(check):
            return
        descriptor = self.route_armed.pop(table)
        previous = self.route_current.get(table)
        self.route_current[table] = descriptor
        kept = (
            previous is not None
            and previous.valid
            and descriptor.valid
            and previous.region == descriptor.region
        )
        if previous is not None and previous.valid and not kept:
            if self._owner_count(self.last, previous.region) == 0:
                self._retire(self.last, previous.region, record.b_cycle)
        if not descriptor.valid:
            self.model.route_commit(table, record.b_cycle, [])
            return
        if not kept:
            self._activate(self.last, descriptor.region, record.b_cycle)
        image = self.images.get((self.last, descriptor.region))
        if image is None or image.descriptor != descriptor or not image.routes:
            raise ModelError(
                f"route commit of table {table} names region {descriptor.region} of pipeline "
                f"{self.last}, which holds no route table with that descriptor"
            )
        self.model.route_commit(table, record.b_cycle, image)

    # image port

    def image_burst(self, burst):
        expected = self.image_response(burst)
        if expected is None:
            return
        if burst.resp not in expected:
            self.error(
                f"cycle {burst.b_cycle}: image burst at {burst.address:#012x} answered "
                f"{burst.resp}, expected {sorted(expected)}"
            )

    def image_response(self, burst):
        target, pipeline, region, offset = split_image_address(burst.address)
        if target >= IMAGE_TARGETS or pipeline >= self.trees or region >= self.regions:
            return {DECERR}
        beats = TARGET_BEATS[target]
        row_bytes = beats * BEAT_BYTES
        if (
            burst.size != AWSIZE_BEAT
            or burst.burst != AWBURST_INCR
            or offset % row_bytes
            or burst.length % beats
        ):
            return {SLVERR}
        state = self.region_state(pipeline, region, burst.aw_cycle)
        if state == REGION_ACTIVE:
            return {SLVERR}
        first_row = offset // row_bytes
        rows = range(first_row, first_row + burst.length // beats)
        first, last = self.bounds.get((region, pipeline, target), (1, 0))
        if target == TARGET_LEAF:
            rows = [slot // self.geometry.leaf_size for slot in rows]
        if any(not first <= row <= last for row in rows):
            return {SLVERR}
        if any(strobe != FULL_STROBE for strobe in burst.strobes):
            return {SLVERR}
        return {OKAY}


def _values(result):
    values = result.to_dict()
    values["sideband_reserved"] = 0
    return values


def _outcome(result):
    return FAIL if result.err_uncorrectable else result.color


def split_image_address(address):
    return address >> 36 & 0xF, address >> 34 & 0x3, address >> 27 & 0x7F, address & 0x7FFFFFF
