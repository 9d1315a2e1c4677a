"""Front end, merge and result queue, as the specification states them.

The testbench stubs take each tree's and the spill bank's answer from the key,
so only the root versions, the merge rules and the action memory are modelled.
"""

from dataclasses import dataclass, field

LATENCY = 38
CREDIT_LIMIT = LATENCY - 2
IDLE_SLOT = 7
ADMIT_SLOTS = 8
ACTION_WORDS = 4
ACTION_DATA_W = 29
ACTION_RESET = 3  # redirect to software
MEM_ID_ACTION = 0x40
MAX_TREES = 4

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

    def __post_init__(self):
        for profile in range(self.profiles):
            for tree in range(self.trees):
                self.banks[profile, tree] = [(0, 0), (0, 0)]
                self.select[profile, tree] = 0
                self.armed[profile, tree] = 0
        self.staged = [ACTION_RESET] * self.profiles
        self.current = [ACTION_RESET] * self.profiles

    def visible(self, profile, tree):
        return self.banks[profile, tree][self.select[profile, tree]]

    def shadow(self, profile, tree):
        return self.banks[profile, tree][1 - self.select[profile, tree]]


class FrontModel:
    def __init__(self, profiles, trees, rules):
        self.profiles = profiles
        self.trees = trees
        self.action_rows = 2 * rules // ACTION_WORDS
        self.code_w = secded_code_width(ACTION_DATA_W)
        self.reset()

    def reset(self):
        self.root = RootState(self.profiles, self.trees)
        # row -> list of (value, state) with state "ok", "corrected" or "uncorrectable"
        self.ram = {}

    # control writes, applied in the cycle they are driven
    def desc_write(self, profile, tree, valid, address):
        if profile < self.profiles and tree < self.trees:
            bank = 1 - self.root.select[profile, tree]
            self.root.banks[profile, tree][bank] = (valid, address)
            self.root.armed[profile, tree] = 1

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
        self.root.epoch = epoch

    def ram_write(self, row, words, flips=()):
        states = ["ok"] * ACTION_WORDS
        per_word = [0] * ACTION_WORDS
        for position in flips:
            per_word[position // self.code_w] += 1
        for word, count in enumerate(per_word):
            if count == 1:
                states[word] = "corrected"
            elif count >= 2:
                states[word] = "uncorrectable"
        self.ram[row] = [(value, state) for value, state in zip(words, states)]

    def ram_word(self, row, word):
        return self.ram.get(row, [(0, "ok")] * ACTION_WORDS)[word]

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

    def classify(self, cycle, tdata):
        key = unpack_key(tdata)
        if key["ipv4"]:
            key["src_addr"] = ipv4_mapped(key["src_addr"])
            key["dst_addr"] = ipv4_mapped(key["dst_addr"])
        root = self.root
        tag = key["tag"]
        profile = key["profile"]
        common = dict(accept=cycle, epoch=root.epoch, frame_length=key["frame_length"])

        if profile >= self.profiles:
            result = Result(tag=tag, err_bad_key=1, action=root.fail)
            return Outcome(result=result, kind="bad_key", **common)

        answers = []
        for tree in range(self.trees):
            answers.append(self.tree_answer(key, tree, root.visible(profile, tree)))
        spill = self.spill_answer(key)

        tree_error = any(a is not None and a["uncorrectable"] for a in answers)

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
            result = Result(tag=tag, err_uncorrectable=1, action=root.fail)
            return Outcome(result=result, kind="uncorrectable", **common)

        if winner is None:
            result = Result(tag=tag, action=root.current[profile])
            return Outcome(result=result, kind="miss", **common)

        if winner == "spill":
            result = Result(
                tag=tag, hit=1, spill_hit=1, rule_id=spill["rule_id"], action=spill["action"]
            )
            return Outcome(result=result, kind="spill_hit", **common)

        answer = answers[winner]
        row = (answer["action_index"] >> 2) % self.action_rows
        word = answer["action_index"] & 3
        value, state = self.ram_word(row, word)
        report = None if state == "ok" else (row, int(state == "uncorrectable"))
        if state == "uncorrectable":
            result = Result(tag=tag, err_uncorrectable=1, action=root.fail)
            return Outcome(result=result, kind="uncorrectable", report=report, **common)
        result = Result(tag=tag, hit=1, rule_id=answer["rule_id"], action=value)
        return Outcome(result=result, kind="tree_hit", report=report, **common)
