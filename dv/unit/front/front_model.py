"""Front end, merge and result queue, as the specification states them.

The testbench stubs take each tree's, the spill bank's and the meter's answer
from the key, so only the root versions, the merge rules, the route result, the
action memory and the use of the meter's answer are modelled.
"""

from dataclasses import dataclass, field, replace

LATENCY = 40
CREDIT_LIMIT = LATENCY - 2
IDLE_SLOT = 7
ADMIT_SLOTS = 8
ACTION_WORDS = 4
ACTION_DATA_W = 29
ACTION_RESET = 3  # redirect to software
MEM_ID_ACTION = 0x40
RATE_CLASS_LSB = 9
RATE_CLASS_MASK = 0xF
COLOR_RED = 2
MAX_TREES = 4
KEY_KEEP_W = 48
RES_KEEP_W = 8

# key fields, least significant first
KEY_FIELDS = [
    ("src_addr", 128),
    ("dst_addr", 128),
    ("src_port", 16),
    ("dst_port", 16),
    ("protocol", 8),
    ("vlan", 12),
    ("dscp", 6),
    ("tcp_flags", 8),
    ("ingress_port", 8),
    ("frame_length", 16),
    ("profile", 6),
    ("tag", 16),
    ("ipv4", 1),
    ("reserved", 15),
]


def pack_key(**values):
    word = 0
    position = 0
    for name, width in KEY_FIELDS:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name} out of range"
        word |= value << position
        position += width
    return word


def unpack_key(word):
    values = {}
    position = 0
    for name, width in KEY_FIELDS:
        values[name] = (word >> position) & ((1 << width) - 1)
        position += width
    return values


def ipv4_mapped(address):
    return (0xFFFF << 32) | (address & 0xFFFFFFFF)


def secded_code_width(data_w):
    check = 1
    while (1 << check) < data_w + check + 1:
        check += 1
    return data_w + check + 1


@dataclass(frozen=True)
class Result:
    tag: int = 0
    rule_id: int = 0
    hit: int = 0
    spill_hit: int = 0
    err_uncorrectable: int = 0
    err_bad_key: int = 0
    action: int = 0

    def pack(self):
        return (
            self.tag
            | self.rule_id << 16
            | self.hit << 31
            | self.spill_hit << 32
            | self.err_uncorrectable << 33
            | self.err_bad_key << 34
            | self.action << 35
        )

    @staticmethod
    def unpack(word):
        return Result(
            tag=word & 0xFFFF,
            rule_id=(word >> 16) & 0x7FFF,
            hit=(word >> 31) & 1,
            spill_hit=(word >> 32) & 1,
            err_uncorrectable=(word >> 33) & 1,
            err_bad_key=(word >> 34) & 1,
            action=(word >> 35) & ((1 << ACTION_DATA_W) - 1),
        )


@dataclass(frozen=True)
class Route:
    route_hit: int = 0
    route_id: int = 0
    next_hop: int = 0

    def pack(self):
        return self.next_hop | self.route_id << 16 | self.route_hit << 31

    @staticmethod
    def unpack(word):
        return Route(
            route_hit=(word >> 31) & 1, route_id=(word >> 16) & 0x7FFF, next_hop=word & 0xFFFF
        )


@dataclass(frozen=True)
class Meter:
    """The meter result of TUSER bits 34:32."""

    metered: int = 0
    color: int = 0

    @staticmethod
    def unpack(word):
        return Meter(metered=(word >> 32) & 1, color=(word >> 33) & 3)


def meter_answer(key):
    """The meter stub's answer from the key's DSCP: color, drop (red only) and
    an uncorrectable meter row."""
    dscp = key["dscp"]
    color = COLOR_RED if dscp & 3 == 3 else dscp & 3
    drop = int(bool(dscp >> 2 & 1) and color == COLOR_RED)
    return color, drop, int(dscp >> 3 == 7)


@dataclass
class Outcome:
    """Everything a key produces, as predicted at its acceptance."""

    accept: int
    result: Result
    kind: str
    epoch: int
    frame_length: int
    report: tuple = None  # (row, uncorrectable) of an action read error
    ties: tuple = ()  # "spill" or "tree" where the winner took a tie
    route: Route = Route()
    route_kind: str = "none"  # "hit", "miss", "no_table" or "error"
    route_notes: list = field(default_factory=list)
    # the lane's meter request (rule ID, frame length) and class, None when idle
    meter_request: tuple = None
    meter_class: int = 0
    meter: Meter = Meter()
    fail_action: int = ACTION_RESET


@dataclass
class RootState:
    profiles: int
    trees: int
    banks: dict = field(default_factory=dict)
    select: dict = field(default_factory=dict)
    armed: dict = field(default_factory=dict)
    staged: list = None
    current: list = None
    fail: int = ACTION_RESET
    epoch: int = 0
    route_tables: int = 4
    # route selects are (ipv4 table, ipv4 enable, ipv6 table, ipv6 enable)
    route_staged: list = None
    route_current: list = None
    hop_staged: list = None
    hop_current: list = None
    fail_hop: int = 0

    def __post_init__(self):
        for profile in range(self.profiles):
            for tree in range(self.trees):
                self.banks[profile, tree] = [(0, 0), (0, 0)]
                self.select[profile, tree] = 0
                self.armed[profile, tree] = 0
        for table in range(self.route_tables):
            self.banks["route", table] = [(0, 0), (0, 0)]
            self.select["route", table] = 0
            self.armed["route", table] = 0
        self.staged = [ACTION_RESET] * self.profiles
        self.current = [ACTION_RESET] * self.profiles
        self.route_staged = [(0, 0, 0, 0)] * self.profiles
        self.route_current = [(0, 0, 0, 0)] * self.profiles
        self.hop_staged = [0] * self.profiles
        self.hop_current = [0] * self.profiles

    def visible(self, profile, tree):
        return self.banks[profile, tree][self.select[profile, tree]]

    def shadow(self, profile, tree):
        return self.banks[profile, tree][1 - self.select[profile, tree]]


class FrontModel:
    def __init__(self, profiles, trees, rules, route_tables, lanes=1):
        self.profiles = profiles
        self.trees = trees
        self.route_tables = route_tables
        self.lanes = lanes
        self.action_rows = 2 * rules // ACTION_WORDS
        self.code_w = secded_code_width(ACTION_DATA_W)
        self.reset()

    def reset(self):
        self.root = RootState(self.profiles, self.trees, route_tables=self.route_tables)
        # each lane's copy: row -> list of (value, state) with state "ok",
        # "corrected" or "uncorrectable"
        self.ram = [{} for _ in range(self.lanes)]

    # control writes, applied in the cycle they are driven
    def desc_write(self, profile, tree, valid, address):
        if profile < self.profiles and tree < self.trees:
            bank = 1 - self.root.select[profile, tree]
            self.root.banks[profile, tree][bank] = (valid, address)
            self.root.armed[profile, tree] = 1

    def route_desc_write(self, table, valid, address):
        if table < self.route_tables:
            bank = 1 - self.root.select["route", table]
            self.root.banks["route", table][bank] = (valid, address)
            self.root.armed["route", table] = 1

    def route_select_write(self, profile, select):
        if profile < self.profiles:
            self.root.route_staged[profile] = select

    def next_hop_write(self, profile, next_hop):
        if profile < self.profiles:
            self.root.hop_staged[profile] = next_hop

    def fail_hop_write(self, next_hop):
        self.root.fail_hop = next_hop

    def route_commit_point(self, table, epoch):
        if table < self.route_tables:
            self.root.select["route", table] ^= 1
            self.root.armed["route", table] = 0
        self.root.epoch = epoch

    def default_write(self, profile, action):
        if profile < self.profiles:
            self.root.staged[profile] = action

    def fail_write(self, action):
        self.root.fail = action

    def commit_point(self, profile, mask, epoch):
        if profile < self.profiles:
            for tree in range(self.trees):
                if mask >> tree & 1:
                    self.root.select[profile, tree] ^= 1
                    self.root.armed[profile, tree] = 0
            self.root.current[profile] = self.root.staged[profile]
            self.root.route_current[profile] = self.root.route_staged[profile]
            self.root.hop_current[profile] = self.root.hop_staged[profile]
        self.root.epoch = epoch

    def ram_write(self, row, words, flips=(), lanes=None):
        """Writes a row into the copies of the given lanes (every lane by default),
        with the flipped codeword bits of an injection."""
        states = ["ok"] * ACTION_WORDS
        per_word = [0] * ACTION_WORDS
        for position in flips:
            per_word[position // self.code_w] += 1
        for word, count in enumerate(per_word):
            if count == 1:
                states[word] = "corrected"
            elif count >= 2:
                states[word] = "uncorrectable"
        for lane in range(self.lanes) if lanes is None else lanes:
            self.ram[lane][row] = [(value, state) for value, state in zip(words, states)]

    def ram_word(self, row, word, lane=0):
        return self.ram[lane].get(row, [(0, "ok")] * ACTION_WORDS)[word]

    # tree and spill stubs
    def tree_answer(self, key, tree, desc):
        addresses = key["dst_addr"] << 128 | key["src_addr"]
        control = (addresses >> (64 * tree)) & ((1 << 64) - 1)
        valid, address = desc
        if not valid:
            return None
        return {
            "action_index": (control & 0xFFFF) ^ address,
            "rule_id": (control >> 16) & 0x7FFF,
            "prio": (control >> 31) & 0xFFFF,
            "hit": (control >> 47) & 1,
            "uncorrectable": (control >> 48) & 1,
        }

    @staticmethod
    def spill_answer(key):
        return {
            "hit": key["tcp_flags"] & 1,
            "prio": key["src_port"],
            "rule_id": key["dst_port"] & 0x7FFF,
            "action": key["vlan"] << 17
            | key["protocol"] << 9
            | key["ingress_port"] << 1
            | (key["tcp_flags"] >> 1 & 1),
        }

    def classify(self, cycle, tdata, full=True, lane=0):
        """The outcome of one lane's key; full is clear for mixed TKEEP bits."""
        key = unpack_key(tdata)
        if key["ipv4"]:
            key["src_addr"] = ipv4_mapped(key["src_addr"])
            key["dst_addr"] = ipv4_mapped(key["dst_addr"])
        root = self.root
        tag = key["tag"]
        profile = key["profile"]
        common = dict(
            accept=cycle, epoch=root.epoch, frame_length=key["frame_length"], fail_action=root.fail
        )

        failed_route = dict(route=Route(next_hop=root.fail_hop), route_kind="error")
        if profile >= self.profiles or not full:
            result = Result(tag=tag, err_bad_key=1, action=root.fail)
            return Outcome(result=result, kind="bad_key", **failed_route, **common)

        # a profile that routes walks its key family's table in the last pipeline
        last = self.trees - 1
        ipv4_table, ipv4_enable, ipv6_table, ipv6_enable = root.route_current[profile]
        routes = bool(ipv4_enable or ipv6_enable)
        descs = [root.visible(profile, tree) for tree in range(self.trees)]
        if routes:
            enable, table = (ipv4_enable, ipv4_table) if key["ipv4"] else (ipv6_enable, ipv6_table)
            descs[last] = root.visible("route", table) if enable else (0, 0)

        answers = []
        for tree in range(self.trees):
            answers.append(self.tree_answer(key, tree, descs[tree]))
        spill = self.spill_answer(key)

        tree_error = any(a is not None and a["uncorrectable"] for a in answers)

        # the route walk never takes part in the rule winner
        route_answer = None
        if routes:
            route_answer = answers[last]
            answers[last] = None
        notes = []
        common["route_notes"] = notes
        if route_answer is not None and route_answer["uncorrectable"]:
            notes.append("route_walk_error")
        if route_answer is not None and route_answer["hit"]:
            rivals = [a for a in answers if a is not None and a["hit"]]
            if spill["hit"]:
                rivals.append(spill)
            route_rank = (route_answer["prio"], route_answer["rule_id"])
            if all(route_rank < (a["prio"], a["rule_id"]) for a in rivals):
                notes.append("last_hit_masked")
            routed = dict(
                route=Route(1, route_answer["rule_id"], route_answer["action_index"]),
                route_kind="hit",
            )
        else:
            kind = "miss" if route_answer is not None else "no_table"
            routed = dict(route=Route(next_hop=root.hop_current[profile]), route_kind=kind)

        # best tree, lowest (prio, rule_id), lower index on a tie
        best_tree = None
        for tree, answer in enumerate(answers):
            if answer is None or not answer["hit"]:
                continue
            if best_tree is None or (answer["prio"], answer["rule_id"]) < (
                answers[best_tree]["prio"],
                answers[best_tree]["rule_id"],
            ):
                best_tree = tree

        winner = None
        if spill["hit"]:
            winner = "spill"
            if best_tree is not None:
                tree_key = (answers[best_tree]["prio"], answers[best_tree]["rule_id"])
                if tree_key < (spill["prio"], spill["rule_id"]):
                    winner = best_tree
        elif best_tree is not None:
            winner = best_tree

        ties = []
        if best_tree is not None:
            best_key = (answers[best_tree]["prio"], answers[best_tree]["rule_id"])
            tied = [
                a for a in answers if a is not None and a["hit"] and
                (a["prio"], a["rule_id"]) == best_key
            ]
            if len(tied) > 1:
                ties.append("tree")
            if spill["hit"] and (spill["prio"], spill["rule_id"]) == best_key:
                ties.append("spill")
        common["ties"] = tuple(ties)

        if tree_error:
            if routed["route_kind"] == "hit":
                notes.append("route_hit_lost")
            result = Result(tag=tag, err_uncorrectable=1, action=root.fail)
            return Outcome(result=result, kind="uncorrectable", **failed_route, **common)

        if winner is None:
            result = Result(tag=tag, action=root.current[profile])
            return Outcome(result=result, kind="miss", **routed, **common)

        common["meter_request"] = (
            spill["rule_id"] if winner == "spill" else answers[winner]["rule_id"],
            key["frame_length"],
        )
        if winner == "spill":
            result = Result(
                tag=tag, hit=1, spill_hit=1, rule_id=spill["rule_id"], action=spill["action"]
            )
            outcome = Outcome(result=result, kind="spill_hit", **routed, **common)
            return self.metered(outcome, key, failed_route)

        answer = answers[winner]
        row = (answer["action_index"] >> 2) % self.action_rows
        word = answer["action_index"] & 3
        value, state = self.ram_word(row, word, lane)
        report = None if state == "ok" else (row, int(state == "uncorrectable"))
        if state == "uncorrectable":
            if routed["route_kind"] == "hit":
                notes.append("route_hit_lost_to_action")
            result = Result(tag=tag, err_uncorrectable=1, action=root.fail)
            return Outcome(
                result=result, kind="uncorrectable", report=report, **failed_route, **common
            )
        if routed["route_kind"] == "hit":
            notes.append("route_beside_rule_hit")
        result = Result(tag=tag, hit=1, rule_id=answer["rule_id"], action=value)
        outcome = Outcome(result=result, kind="tree_hit", report=report, **routed, **common)
        return self.metered(outcome, key, failed_route)

    @staticmethod
    def metered(outcome, key, failed_route):
        """A hit of a nonzero rate class takes the meter's answer: its color, red
        drop, or the fail result for an uncorrectable meter row."""
        rate_class = outcome.result.action >> RATE_CLASS_LSB & RATE_CLASS_MASK
        if not rate_class:
            return outcome
        outcome.meter_class = rate_class
        color, drop, uncorrectable = meter_answer(key)
        if uncorrectable:
            outcome.result = Result(
                tag=outcome.result.tag, err_uncorrectable=1, action=outcome.fail_action
            )
            outcome.kind = "meter_uncorrectable"
            outcome.route = failed_route["route"]
            outcome.route_kind = failed_route["route_kind"]
            return outcome
        outcome.meter = Meter(1, color)
        if drop:
            outcome.result = replace(outcome.result, action=outcome.result.action & ~3)
            outcome.route_notes.append("red_drop")
        return outcome
