"""Cycle model of the control registers, written from the register description."""

from dataclasses import dataclass, field

OKAY = 0
SLVERR = 2
DECERR = 3

ID_VALUE = 0x534B0100
LATENCY = 40
ACTION_MASK = (1 << 29) - 1
ACTION_RESET = 3
DESC_HIGH_MASK = (1 << 22) - 1
STAGE_WORDS = 16
COMMIT_OK = 0

# offsets
ID = 0x000
CONFIG0 = 0x004
CONFIG1 = 0x008
STATUS = 0x010
INT_STATUS = 0x020
INT_ENABLE = 0x024
FAIL_ACTION = 0x030
FAIL_NEXT_HOP = 0x034
COMMIT = 0x040
COMMIT_STATUS = 0x044
DESC_DATA0 = 0x050
DESC_DATA1 = 0x054
DESC_WRITE = 0x058
REGION_SELECT = 0x060
REGION_BOUNDS = 0x064
REGION_STATE = 0x068
SPILL_STAGE = 0x080
SPILL_LOAD = 0x0C0
SPILL_DISARM = 0x0C4
SPILL_SELECT = 0x0C8
SPILL_STATE = 0x0CC
DEFAULT_ACTION = 0x100
COUNTERS = 0x200
SCRUB_CONTROL = 0x300
SCRUB_PASSES = 0x304
INJECT = 0x310
INJECT_POS = 0x314
CORR_LAST = 0x320
UE_LOG = 0x330
UE_LOG_STATUS = 0x334
STATS_CMD = 0x400
STATS_STATUS = 0x404
STATS_PACKETS = 0x408
STATS_BYTES_LO = 0x40C
STATS_BYTES_HI = 0x410
STATS_FLAGS = 0x414
ROUTE_SELECT = 0x500
DEFAULT_NEXT_HOP = 0x600
METER_CMD = 0x700
METER_CLASS = 0x704
METER_PEAK_FINISH = 0x708
METER_COMMIT_FINISH = 0x70C
METER_APPLY = 0x710
METER_CONTROL = 0x714
METER_SWEEP = 0x718

# meter profile k from 1 to 15: field f at METER_PROFILE + 32 k + 4 f
METER_PROFILE = 0x800
METER_PROFILE_STRIDE = 32
METER_PROFILES = 16
METER_PEAK_RATE = METER_PROFILE
METER_COMMIT_RATE = METER_PROFILE + 0x4
METER_PEAK_BURST = METER_PROFILE + 0x8
METER_COMMIT_BURST = METER_PROFILE + 0xC
METER_PROFILE_CONTROL = METER_PROFILE + 0x10
METER_PEAK_CLOCK = METER_PROFILE + 0x14
METER_COMMIT_CLOCK = METER_PROFILE + 0x18
METER_FIELDS = (
    METER_PEAK_RATE, METER_COMMIT_RATE, METER_PEAK_BURST, METER_COMMIT_BURST,
    METER_PROFILE_CONTROL, METER_PEAK_CLOCK, METER_COMMIT_CLOCK,
)
# staged fields in register order, with their masks
METER_STAGED = (METER_PEAK_RATE, METER_COMMIT_RATE, METER_PEAK_BURST, METER_COMMIT_BURST,
                METER_PROFILE_CONTROL)
METER_RATE_MASK = (1 << 31) - 1
METER_BURST_MASK = (1 << 25) - 1
METER_MASKS = (METER_RATE_MASK, METER_RATE_MASK, METER_BURST_MASK, METER_BURST_MASK, 1)
METER_OP_READ = 0
METER_OP_UNUSED = 3

# route forms of DESC_WRITE and COMMIT
ROUTE_FORM = 1 << 31
ROUTE_TABLE_LSB = 24
NEXT_HOP_MASK = 0xFFFF

RULE_ID_MASK = (1 << 15) - 1
INJ_POS_MASK = (1 << 10) - 1
MEM_ID_MASK = 0x7F

# lane fields: CONFIG1 [31:30], INJECT [20], CORR_LAST and UE_LOG [24]
CONFIG1_LANES_LSB = 30
INJECT_LANE_BIT = 20
ERR_LANE_BIT = 24

# counter indices
COUNT_KEYS = 0
COUNT_RESULTS = 1
COUNT_HITS = 2
COUNT_SPILL_HITS = 3
COUNT_MISSES = 4
COUNT_UNCORRECTABLE = 5
COUNT_BAD_KEYS = 6
COUNT_CORRECTED = 7
COUNT_IMAGE_ERRORS = 8
COUNT_COMMIT_REFUSALS = 9
COUNT_LOST_REPORTS = 10
COUNT_ROUTE_HITS = 11
COUNT_ROUTE_MISSES = 12
COUNT_GREEN = 13
COUNT_YELLOW = 14
COUNT_RED = 15
COUNTER_SLOTS = 16
MAPPED_COUNTERS = tuple(range(COUNTER_SLOTS))

# result event bits of one lane, key in the top bit; lane l on bits from 12 l
EVENT_BITS = 12
EVENT_KEY = 11
EVENT_COUNTERS = {
    10: COUNT_RESULTS,
    9: COUNT_HITS,
    8: COUNT_SPILL_HITS,
    7: COUNT_MISSES,
    6: COUNT_UNCORRECTABLE,
    5: COUNT_BAD_KEYS,
    4: COUNT_ROUTE_HITS,
    3: COUNT_ROUTE_MISSES,
    2: COUNT_GREEN,
    1: COUNT_YELLOW,
    0: COUNT_RED,
}

INT_COMMIT_REFUSED = 1 << 0
INT_IMAGE_ERROR = 1 << 1
INT_UNCORRECTABLE = 1 << 2
INT_LOG_OVERFLOW = 1 << 3
INT_STATS_SATURATED = 1 << 4
INT_IMPLEMENTED = 0x1F

READ_ONLY = {
    ID, CONFIG0, CONFIG1, STATUS, COMMIT_STATUS, REGION_STATE, SPILL_STATE, SCRUB_PASSES,
    CORR_LAST, UE_LOG, UE_LOG_STATUS, STATS_STATUS, STATS_PACKETS, STATS_BYTES_LO,
    STATS_BYTES_HI, STATS_FLAGS, METER_SWEEP, METER_PEAK_CLOCK, METER_COMMIT_CLOCK,
}
WRITE_ONLY = {COMMIT, DESC_WRITE, SPILL_LOAD, SPILL_DISARM, STATS_CMD, METER_CMD, METER_APPLY}
SINGLE = {
    ID, CONFIG0, CONFIG1, STATUS, INT_STATUS, INT_ENABLE, FAIL_ACTION, FAIL_NEXT_HOP, COMMIT,
    COMMIT_STATUS,
    DESC_DATA0, DESC_DATA1, DESC_WRITE, REGION_SELECT, REGION_BOUNDS, REGION_STATE, SPILL_LOAD,
    SPILL_DISARM, SPILL_SELECT, SPILL_STATE, SCRUB_CONTROL, SCRUB_PASSES, INJECT, INJECT_POS,
    CORR_LAST, UE_LOG, UE_LOG_STATUS, STATS_CMD, STATS_STATUS, STATS_PACKETS, STATS_BYTES_LO,
    STATS_BYTES_HI, STATS_FLAGS, METER_CMD, METER_CLASS, METER_PEAK_FINISH, METER_COMMIT_FINISH,
    METER_APPLY, METER_CONTROL, METER_SWEEP,
}


def route_select_fields(data):
    """(IPv4 table, IPv4 enable, IPv6 table, IPv6 enable) of a ROUTE_SELECT word."""
    return data & 0xF, data >> 7 & 1, data >> 8 & 0xF, data >> 15 & 1


def route_select_word(fields):
    ipv4_table, ipv4_enable, ipv6_table, ipv6_enable = fields
    return ipv4_table | ipv4_enable << 7 | ipv6_table << 8 | ipv6_enable << 15


def decode(address):
    """Register name and index for a byte address, or None when unmapped."""
    word = address & ~3 & 0xFFFF
    if word in SINGLE:
        return word, 0
    if SPILL_STAGE <= word < SPILL_STAGE + 4 * STAGE_WORDS:
        return SPILL_STAGE, (word - SPILL_STAGE) // 4
    for name in (DEFAULT_ACTION, ROUTE_SELECT, DEFAULT_NEXT_HOP):
        if name <= word < name + 4 * 64:
            return name, (word - name) // 4
    if COUNTERS <= word < COUNTERS + 4 * COUNTER_SLOTS:
        index = (word - COUNTERS) // 4
        if index in MAPPED_COUNTERS:
            return COUNTERS, index
    if METER_PROFILE <= word < METER_PROFILE + METER_PROFILE_STRIDE * METER_PROFILES:
        profile, offset = divmod(word - METER_PROFILE, METER_PROFILE_STRIDE)
        if profile and offset // 4 < len(METER_FIELDS):
            return METER_FIELDS[offset // 4], profile
    return None, 0


@dataclass
class Params:
    profiles: int = 16
    trees: int = 4
    leaf_size: int = 8
    rules: int = 32768
    spill: int = 64
    regions: int = 32
    route_tables: int = 4
    lanes: int = 1


@dataclass
class Snapshot:
    """What a read sampled in one cycle can return."""

    registers: dict
    counts: list
    fail_action: int
    default_staged: list
    fail_next_hop: int
    route_select_staged: list
    next_hop_staged: list
    region_bounds: int
    region_state: int
    region_pending: int
    spill_state: int
    init_done: int
    update_idle: int
    epoch: int
    ecc: dict
    stats: dict
    meter: dict


@dataclass
class Command:
    kind: str
    fields: tuple

    def __str__(self):
        return f"{self.kind}{self.fields}"


@dataclass
class CsrModel:
    params: Params
    registers: dict = field(default_factory=dict)
    counts: list = field(default_factory=list)
    event_pipe: list = field(default_factory=list)
    commands: dict = field(default_factory=dict)
    b_valid: bool = False
    b_resp: int = OKAY
    wait_commit: bool = False
    wait_bounds: bool = False
    wait_load: bool = False
    wait_stats: bool = False
    stats_rule: int = 0
    wait_meter: bool = False
    meter_cmd: dict = None
    wait_apply: bool = False
    apply_from: int = 0
    meter_op: int = 0

    def __post_init__(self):
        self.reset()

    def reset(self):
        self.registers = {
            "int_status": 0,
            "int_enable": 0,
            "desc_low": 0,
            "desc_high": 0,
            "region_index": 0,
            "region_pipeline": 0,
            "region_mem": 0,
            "spill_select": 0,
            "commit_code": COMMIT_OK,
            "commit_refusals": 0,
            "stage": [0] * STAGE_WORDS,
            "scrub_enable": 0,
            "scrub_interval": 0,
            "inject_mem_id": 0,
            "inject_two": 0,
            "inject_lane": 0,
            "inject_pos0": 0,
            "inject_pos1": 0,
            "meter_class": 0,
            "meter_peak_finish": 0,
            "meter_commit_finish": 0,
            "meter_sweep": 1,
            "meter_profiles": [[0] * len(METER_STAGED) for _ in range(METER_PROFILES)],
        }
        self.counts = [0] * COUNTER_SLOTS
        self.event_pipe = [0] * COUNTER_SLOTS
        self.commands = {}
        self.b_valid = False
        self.b_resp = OKAY
        self.wait_commit = False
        self.wait_bounds = False
        self.wait_load = False
        self.wait_stats = False
        self.stats_rule = 0
        self.wait_meter = False
        self.meter_cmd = None
        self.wait_apply = False
        self.apply_from = 0
        self.meter_op = 0

    # selections as the registers hold them
    def region_key(self):
        r = self.registers
        return r["region_pipeline"], r["region_index"], r["region_mem"]

    def region_selected(self):
        pipeline, index, mem = self.region_key()
        p = self.params
        return index < p.regions and pipeline < p.trees and mem <= 9

    def irq(self):
        r = self.registers
        return int(bool(r["int_status"] & r["int_enable"]))

    def write_slot_free(self, bready):
        if self.wait_commit or self.wait_bounds or self.wait_load or self.wait_stats:
            return False
        if self.wait_meter or self.wait_apply:
            return False
        return not self.b_valid or bool(bready)

    def b_offer(self, commit_rsp_valid, commit_code):
        """BVALID and BRESP in this cycle."""
        if self.wait_commit and commit_rsp_valid:
            return True, OKAY if commit_code == COMMIT_OK else SLVERR
        return self.b_valid, self.b_resp

    def snap_due(self, snap_busy):
        """Rule of the snapshot command given to the statistics unit in this cycle, or None."""
        if self.wait_stats and not snap_busy:
            return self.stats_rule
        return None

    def meter_offer(self, cycle):
        """The meter command offered in this cycle: (op, rule, class, peak finish,
        commit finish), or None. It is offered from the second cycle after the
        handshake until the meter takes it."""
        command = self.meter_cmd
        if command is None or cycle < command["from"]:
            return None
        r = self.registers
        return (command["op"], command["rule"], r["meter_class"], r["meter_peak_finish"],
                r["meter_commit_finish"])

    def apply_due(self, cycle, ready):
        """The apply pulse: from the second cycle after the handshake, once the meter is ready."""
        return self.wait_apply and cycle >= self.apply_from and bool(ready)

    def expect_command(self, cycle, command):
        assert cycle not in self.commands, "model issued two commands for one cycle"
        self.commands[cycle] = command

    def stage_data(self):
        data = 0
        for index, word in enumerate(self.registers["stage"]):
            data |= word << (32 * index)
        return data

    def write(self, cycle, address, data, strobe):
        """A write handshaken in this cycle; returns its response when immediate."""
        p = self.params
        r = self.registers
        name, index = decode(address)
        if name is None:
            return DECERR
        if name in READ_ONLY or name == COUNTERS or strobe != 0xF:
            return SLVERR
        nxt = cycle + 1
        if name == INT_STATUS:
            r["int_status"] &= ~data
        elif name == INT_ENABLE:
            r["int_enable"] = data & INT_IMPLEMENTED
        elif name == FAIL_ACTION:
            self.expect_command(nxt, Command("fail", (data & ACTION_MASK,)))
        elif name == FAIL_NEXT_HOP:
            self.expect_command(nxt, Command("fail_hop", (data & NEXT_HOP_MASK,)))
        elif name == COMMIT:
            if data & ROUTE_FORM:
                fields = (1, data >> ROUTE_TABLE_LSB & 0xF, 0, 0, 0)
            else:
                fields = (0, 0, data & 0x3F, (data >> 8) & 0xF, (data >> 16) & 1)
            self.expect_command(nxt, Command("commit", fields))
            self.wait_commit = True
            return None
        elif name == DESC_DATA0:
            r["desc_low"] = data
        elif name == DESC_DATA1:
            r["desc_high"] = data & DESC_HIGH_MASK
        elif name == DESC_WRITE:
            descriptor = (r["desc_high"] << 32) | r["desc_low"]
            if data & ROUTE_FORM:
                table = data >> ROUTE_TABLE_LSB & 0xF
                if table >= p.route_tables:
                    return SLVERR
                fields = (1, table, 0, 0, descriptor)
            else:
                profile, tree = data & 0x3F, (data >> 8) & 0x3
                if profile >= p.profiles or tree >= p.trees:
                    return SLVERR
                fields = (0, 0, profile, tree, descriptor)
            self.expect_command(nxt, Command("desc", fields))
        elif name == REGION_SELECT:
            r["region_index"] = data & 0x7F
            r["region_pipeline"] = (data >> 8) & 0x3
            r["region_mem"] = (data >> 12) & 0xF
        elif name == REGION_BOUNDS:
            if not self.region_selected():
                return SLVERR
            self.expect_command(nxt, Command("bounds", self.region_key() + (data,)))
            self.wait_bounds = True
            return None
        elif name == SPILL_STAGE:
            r["stage"][index] = data
        elif name == SPILL_LOAD:
            fields = (data & 0x3F, (data >> 8) & 0x3F, self.stage_data())
            self.expect_command(nxt, Command("load", fields))
            self.wait_load = True
            return None
        elif name == SPILL_DISARM:
            entry = data & 0x3F
            if entry >= p.spill:
                return SLVERR
            self.expect_command(nxt, Command("disarm", (entry,)))
        elif name == SPILL_SELECT:
            r["spill_select"] = data & 0x3F
        elif name == DEFAULT_ACTION:
            if index >= p.profiles:
                return SLVERR
            self.expect_command(nxt, Command("default", (index, data & ACTION_MASK)))
        elif name == ROUTE_SELECT:
            fields = route_select_fields(data)
            ipv4_table, ipv4_enable, ipv6_table, ipv6_enable = fields
            if index >= p.profiles:
                return SLVERR
            if (ipv4_enable and ipv4_table >= p.route_tables) or (
                ipv6_enable and ipv6_table >= p.route_tables
            ):
                return SLVERR
            self.expect_command(nxt, Command("route_select", (index,) + fields))
        elif name == DEFAULT_NEXT_HOP:
            if index >= p.profiles:
                return SLVERR
            self.expect_command(nxt, Command("next_hop", (index, data & NEXT_HOP_MASK)))
        elif name == SCRUB_CONTROL:
            r["scrub_enable"] = data & 1
            r["scrub_interval"] = data >> 16 & 0xFFFF
        elif name == INJECT_POS:
            r["inject_pos0"] = data & INJ_POS_MASK
            r["inject_pos1"] = data >> 16 & INJ_POS_MASK
        elif name == INJECT:
            r["inject_mem_id"] = data & MEM_ID_MASK
            r["inject_two"] = data >> 16 & 1
            # one lane has no injection lane, and the bit is dropped
            r["inject_lane"] = data >> INJECT_LANE_BIT & 1 if p.lanes > 1 else 0
            fields = (
                data >> 31 & 1, r["inject_mem_id"], r["inject_two"], r["inject_pos0"],
                r["inject_pos1"], r["inject_lane"],
            )
            self.expect_command(nxt, Command("inject", fields))
        elif name == STATS_CMD:
            rule = data & RULE_ID_MASK
            if rule >= p.rules:
                return SLVERR
            self.wait_stats = True
            self.stats_rule = rule
            return None
        elif name == METER_CMD:
            rule, op = data & RULE_ID_MASK, data >> 16 & 3
            if rule >= p.rules or op == METER_OP_UNUSED:
                return SLVERR
            self.wait_meter = True
            self.meter_cmd = {"from": cycle + 2, "op": op, "rule": rule}
            return None
        elif name == METER_APPLY:
            self.wait_apply = True
            self.apply_from = cycle + 2
            return None
        elif name == METER_CLASS:
            r["meter_class"] = data & 0xF
        elif name == METER_PEAK_FINISH:
            r["meter_peak_finish"] = data
        elif name == METER_COMMIT_FINISH:
            r["meter_commit_finish"] = data
        elif name == METER_CONTROL:
            r["meter_sweep"] = data & 1
        elif name in METER_STAGED:
            field_index = METER_STAGED.index(name)
            r["meter_profiles"][index][field_index] = data & METER_MASKS[field_index]
        return OKAY

    def edge(self, cycle, inputs, handshake):
        """Advance over the clock edge that ends this cycle.

        inputs holds what the bench drove in the cycle; handshake is None or the
        (address, data, strobe) of a write taken in the cycle.
        """
        r = self.registers
        if not inputs["rst_n"]:
            self.reset()
            return

        # response channel
        bvalid, _ = self.b_offer(inputs["commit_rsp_valid"], inputs["commit_rsp_code"])
        commit_done = self.wait_commit and inputs["commit_rsp_valid"]
        commit_refused = commit_done and inputs["commit_rsp_code"] != COMMIT_OK
        if bvalid and inputs["bready"]:
            self.b_valid = False
        elif commit_done:
            self.b_valid = True
            self.b_resp = SLVERR if commit_refused else OKAY
        if commit_done:
            self.wait_commit = False
            r["commit_code"] = inputs["commit_rsp_code"]
            if commit_refused:
                r["commit_refusals"] = min(r["commit_refusals"] + 1, 0xFFFF)
        if self.wait_bounds and inputs["bounds_done"]:
            self.wait_bounds = False
            self.b_valid = True
            self.b_resp = OKAY if inputs["bounds_ok"] else SLVERR
        if self.wait_load:
            self.wait_load = False
            self.b_valid = True
            self.b_resp = OKAY if inputs["spill_load_ok"] else SLVERR
        if self.snap_due(inputs["snap_busy"]) is not None:
            self.wait_stats = False
            self.b_valid = True
            self.b_resp = OKAY

        # a meter command answers the cycle after it is done, an apply after its pulse
        if self.meter_offer(cycle) is not None and inputs["meter_cmd_ready"]:
            self.meter_op = self.meter_cmd["op"]
            self.meter_cmd = None
        if self.wait_meter and inputs["meter_done"]:
            read = self.meter_op == METER_OP_READ
            self.wait_meter = False
            self.b_valid = True
            self.b_resp = SLVERR if read and inputs["meter_uncorrectable"] else OKAY
            if read:
                (r["meter_class"], r["meter_peak_finish"],
                 r["meter_commit_finish"]) = inputs["meter_row"]
        if self.apply_due(cycle, inputs["meter_apply_ready"]):
            self.wait_apply = False
            self.b_valid = True
            self.b_resp = OKAY

        # interrupt sources; a write-one-to-clear in the same cycle loses to them
        int_set = 0
        if commit_refused:
            int_set |= INT_COMMIT_REFUSED
        if inputs["image_error"]:
            int_set |= INT_IMAGE_ERROR
        if inputs["uncorrectable"]:
            int_set |= INT_UNCORRECTABLE
        if inputs["log_overflow"]:
            int_set |= INT_LOG_OVERFLOW
        if inputs["stats_saturated"]:
            int_set |= INT_STATS_SATURATED

        # counters see their events one cycle late
        for index in range(COUNTER_SLOTS):
            self.counts[index] = (self.counts[index] + self.event_pipe[index]) & 0xFFFFFFFF
        events = inputs["events"]
        pipe = [0] * COUNTER_SLOTS
        for lane in range(self.params.lanes):
            lane_events = events >> (EVENT_BITS * lane)
            keys = inputs["keys_accepted"] > lane or (lane_events >> EVENT_KEY) & 1
            pipe[COUNT_KEYS] += int(bool(keys))
            for bit, index in EVENT_COUNTERS.items():
                pipe[index] += (lane_events >> bit) & 1
        pipe[COUNT_CORRECTED] = int(bool(inputs["corrected"]))
        pipe[COUNT_IMAGE_ERRORS] = int(bool(inputs["image_error"]))
        pipe[COUNT_COMMIT_REFUSALS] = int(bool(commit_refused))
        pipe[COUNT_LOST_REPORTS] = inputs["lost_count"]
        self.event_pipe = pipe

        if handshake is not None:
            address, data, strobe = handshake
            response = self.write(cycle, address, data, strobe)
            if response is not None:
                self.b_valid = True
                self.b_resp = response

        r["int_status"] = (r["int_status"] | int_set) & INT_IMPLEMENTED

    def snapshot(self, stubs, inputs):
        r = dict(self.registers)
        r["stage"] = list(self.registers["stage"])
        r["meter_profiles"] = [list(fields) for fields in self.registers["meter_profiles"]]
        key = self.region_key()
        return Snapshot(
            registers=r,
            counts=list(self.counts),
            fail_action=stubs.fail_action,
            default_staged=list(stubs.default_staged),
            fail_next_hop=stubs.fail_next_hop,
            route_select_staged=list(stubs.route_select_staged),
            next_hop_staged=list(stubs.next_hop_staged),
            region_bounds=stubs.region_bounds.get(key, 0),
            region_state=stubs.region_state_of(key),
            region_pending=stubs.region_pending_of(key),
            spill_state=stubs.spill_state_of(r["spill_select"]),
            init_done=inputs["init_done"],
            update_idle=inputs["update_idle"],
            epoch=inputs["epoch"],
            ecc=stubs.ecc_view(),
            stats=stubs.stats_view(),
            meter=stubs.meter_view(),
        )

    def read(self, address, snap):
        """Data and response of a read sampled in the snapshot's cycle."""
        p = self.params
        r = snap.registers
        name, index = decode(address)
        if name is None:
            return 0, DECERR
        if name in WRITE_ONLY:
            return 0, SLVERR
        if name == ID:
            return ID_VALUE, OKAY
        if name == CONFIG0:
            value = p.profiles | p.trees << 8 | p.leaf_size << 12 | p.spill << 16
            return value | LATENCY << 24, OKAY
        if name == CONFIG1:
            value = p.rules | p.regions << 17 | p.route_tables << 25
            return value | (p.lanes - 1) << CONFIG1_LANES_LSB, OKAY
        if name == STATUS:
            return snap.init_done | snap.update_idle << 1, OKAY
        if name == INT_STATUS:
            return r["int_status"], OKAY
        if name == INT_ENABLE:
            return r["int_enable"], OKAY
        if name == FAIL_ACTION:
            return snap.fail_action, OKAY
        if name == FAIL_NEXT_HOP:
            return snap.fail_next_hop, OKAY
        if name == ROUTE_SELECT:
            if index >= p.profiles:
                return 0, SLVERR
            return route_select_word(snap.route_select_staged[index]), OKAY
        if name == DEFAULT_NEXT_HOP:
            if index >= p.profiles:
                return 0, SLVERR
            return snap.next_hop_staged[index], OKAY
        if name == COMMIT_STATUS:
            return r["commit_code"] | r["commit_refusals"] << 16, OKAY
        if name == DESC_DATA0:
            return r["desc_low"], OKAY
        if name == DESC_DATA1:
            return r["desc_high"], OKAY
        if name == REGION_SELECT:
            value = r["region_index"] | r["region_pipeline"] << 8 | r["region_mem"] << 12
            return value, OKAY
        selected = (
            r["region_index"] < p.regions and r["region_pipeline"] < p.trees
            and r["region_mem"] <= 9
        )
        if name == REGION_BOUNDS:
            return (snap.region_bounds, OKAY) if selected else (0, SLVERR)
        if name == REGION_STATE:
            if not selected:
                return 0, SLVERR
            state = 2 if snap.region_state == 3 else snap.region_state
            return state | snap.region_pending << 16, OKAY
        if name == SPILL_STAGE:
            return r["stage"][index], OKAY
        if name == SPILL_SELECT:
            return r["spill_select"], OKAY
        if name == SPILL_STATE:
            if r["spill_select"] >= p.spill:
                return 0, SLVERR
            return snap.spill_state, OKAY
        if name == DEFAULT_ACTION:
            if index >= p.profiles:
                return 0, SLVERR
            return snap.default_staged[index], OKAY
        if name == COUNTERS:
            return snap.counts[index], OKAY
        ecc = snap.ecc
        stats = snap.stats
        if name == SCRUB_CONTROL:
            return r["scrub_enable"] | r["scrub_interval"] << 16, OKAY
        if name == SCRUB_PASSES:
            return ecc["passes"], OKAY
        if name == INJECT:
            value = r["inject_mem_id"] | r["inject_two"] << 16 | ecc["armed"] << 31
            return value | r["inject_lane"] << INJECT_LANE_BIT, OKAY
        if name == INJECT_POS:
            return r["inject_pos0"] | r["inject_pos1"] << 16, OKAY
        # the lane of an error reads as zero with one lane, whatever the input
        if name == CORR_LAST:
            valid, memory, row, lane = ecc["corr_last"]
            lane = lane if p.lanes > 1 else 0
            return row | memory << 16 | lane << ERR_LANE_BIT | valid << 31, OKAY
        if name == UE_LOG:
            if not ecc["log"]:
                return 0, OKAY
            scrub, memory, row, lane = ecc["log"][0]
            lane = lane if p.lanes > 1 else 0
            return row | memory << 16 | lane << ERR_LANE_BIT | scrub << 30 | 1 << 31, OKAY
        if name == UE_LOG_STATUS:
            return len(ecc["log"]) | ecc["lost"] << 16, OKAY
        if name == STATS_STATUS:
            return stats["busy"] | stats["valid"] << 1, OKAY
        if name == STATS_PACKETS:
            return stats["packets"], OKAY
        if name == STATS_BYTES_LO:
            return stats["bytes"] & 0xFFFFFFFF, OKAY
        if name == STATS_BYTES_HI:
            return stats["bytes"] >> 32 & 0xFF, OKAY
        if name == STATS_FLAGS:
            return stats["flags"], OKAY
        if name == METER_CLASS:
            return r["meter_class"], OKAY
        if name == METER_PEAK_FINISH:
            return r["meter_peak_finish"], OKAY
        if name == METER_COMMIT_FINISH:
            return r["meter_commit_finish"], OKAY
        if name == METER_CONTROL:
            return r["meter_sweep"], OKAY
        if name == METER_SWEEP:
            return snap.meter["passes"], OKAY
        if name in METER_STAGED:
            return r["meter_profiles"][index][METER_STAGED.index(name)], OKAY
        if name == METER_PEAK_CLOCK:
            return snap.meter["clocks"][index][0], OKAY
        if name == METER_COMMIT_CLOCK:
            return snap.meter["clocks"][index][1], OKAY
        raise AssertionError(f"read of {address:#x} not modelled")
