import os

from cocotb_coverage.coverage import CoverPoint, coverage_db
from skmodel import regs


@CoverPoint("sk.key.window", xf=lambda count: count, bins=list(range(8)))
def sample_key_window(count):
    pass


@CoverPoint("sk.key.family", xf=lambda ipv4: "ipv4" if ipv4 else "ipv6", bins=["ipv4", "ipv6"])
def sample_key_family(ipv4):
    pass


@CoverPoint(
    "sk.result.kind",
    xf=lambda kind: kind,
    bins=["hit", "spill_hit", "miss", "err_uncorrectable", "err_bad_key"],
)
def sample_result_kind(kind):
    pass


@CoverPoint("sk.result.latency", xf=lambda exact: exact, bins=["exact", "after_stall"])
def sample_result_latency(exact):
    pass


STALL_BINS = [(1, 1), (2, 7), (8, 39), (40, 199), (200, 1 << 30)]


@CoverPoint(
    "sk.result.stall",
    xf=lambda length: length,
    bins=STALL_BINS,
    rel=lambda length, limits: limits[0] <= length <= limits[1],
)
def sample_result_stall(length):
    pass


@CoverPoint("sk.commit.key_offset", xf=lambda offset: offset, bins=[-2, -1, 0, 1])
def sample_commit_key_offset(offset):
    pass


@CoverPoint("sk.commit.outcome", xf=lambda outcome: outcome, bins=["okay", "refused"])
def sample_commit_outcome(outcome):
    pass


@CoverPoint("sk.image.commit_offset", xf=lambda offset: offset, bins=[-1, 0, 1])
def sample_image_commit_offset(offset):
    pass


@CoverPoint("sk.image.held_release", xf=lambda event: event, bins=["held", "released_at_drain"])
def sample_image_held(event):
    pass


@CoverPoint("sk.reset.during", xf=lambda state: state, bins=["idle", "traffic", "update"])
def sample_reset_during(state):
    pass


@CoverPoint(
    "sk.reset.first_access",
    xf=lambda port: port,
    bins=["key", "result", "image_write", "image_read", "csr_write", "csr_read"],
)
def sample_reset_first_access(port):
    pass


@CoverPoint(
    "sk.corner",
    xf=lambda name: name,
    bins=["full_wildcard", "split_threshold", "port_0", "port_65535"],
)
def sample_corner(name):
    pass


TREE_LEVELS = ["cut0", "cut1"] + [f"split{level}" for level in range(6)] + ["leaf"]
PIPELINES = 4


@CoverPoint(
    "sk.tree.depth",
    xf=lambda pipeline, level: f"p{pipeline}.{level}",
    bins=[f"p{pipeline}.{level}" for pipeline in range(PIPELINES) for level in TREE_LEVELS],
)
def sample_tree_depth(pipeline, level):
    pass


ROUTE_RESULTS = ["route_hit_ipv4", "route_hit_ipv6", "route_miss_ipv4", "route_miss_ipv6"]


@CoverPoint("sk.route.result", xf=lambda kind: kind, bins=ROUTE_RESULTS)
def sample_route_result(kind):
    pass


@CoverPoint("sk.route.walk", xf=lambda kind: kind, bins=["cuts_only", "splits"])
def sample_route_walk(kind):
    pass


ROUTE_COMMITS = ["okay", "bad_table", "not_armed", "region_busy", "rows_pending"]


@CoverPoint("sk.route.commit", xf=lambda outcome: outcome, bins=ROUTE_COMMITS)
def sample_route_commit(outcome):
    pass


@CoverPoint("sk.commit.route_conflict", xf=lambda outcome: outcome, bins=["refused"])
def sample_route_conflict(outcome):
    pass


def route_commit_bin(code):
    """Bin of sk.route.commit for a route commit's status code."""
    names = {
        regs.COMMIT_OK: "okay",
        regs.COMMIT_BAD_TABLE: "bad_table",
        regs.COMMIT_NOT_ARMED: "not_armed",
        regs.COMMIT_REGION_BUSY: "region_busy",
        regs.COMMIT_ROWS_PENDING: "rows_pending",
    }
    return names[code]


LANE_PATTERNS = ["lane0", "lane1", "both", "none", "mixed_keep"]


@CoverPoint("sk.lanes.pattern", xf=lambda pattern: pattern, bins=LANE_PATTERNS)
def sample_lane_pattern(pattern):
    pass


@CoverPoint("sk.lanes.same_rule", xf=lambda kind: kind, bins=["both_lanes"])
def sample_lanes_same_rule(kind):
    pass


@CoverPoint(
    "sk.lanes.commit_point",
    xf=lambda form, pattern: f"{form}.{pattern}",
    bins=[f"{form}.{pattern}" for form in ("profile", "route", "spill") for pattern in LANE_PATTERNS],
)
def sample_lanes_commit_point(form, pattern):
    pass


METER_RESULTS = ["green", "yellow", "red", "red_dropped", "failed"]


@CoverPoint("sk.meter.result", xf=lambda kind: kind, bins=METER_RESULTS)
def sample_meter_result(kind):
    pass


@CoverPoint("sk.meter.same_meter", xf=lambda kind: kind, bins=["both_lanes"])
def sample_meter_same_meter(kind):
    pass


SWITCH_CASES = [
    f"{form}.{pattern}.lane{lane}.{offset}"
    for form in ("profile", "route", "spill")
    for pattern, lanes in (("both", (0, 1)), ("lane0", (0,)), ("lane1", (1,)))
    for lane in lanes
    for offset in (-2, -1, 0, 1)
]


@CoverPoint("sk.lanes.commit_switch", xf=lambda case: case, bins=SWITCH_CASES)
def sample_lanes_commit_switch(case):
    pass


METER_COLORS = ["green", "yellow", "red"]
METER_FORWARD_PATTERNS = ["one_lane", "lane0_lane0", "lane0_lane1", "lane1_lane0", "lane1_lane1"]
METER_DISTANCES = range(1, 9)


@CoverPoint(
    "sk.meter.forwarding",
    xf=lambda pattern, distance, color: f"{pattern}.d{distance}.{color}",
    bins=[f"{pattern}.d{distance}.{color}" for pattern in METER_FORWARD_PATTERNS
          for distance in METER_DISTANCES for color in METER_COLORS]
    + [f"same_beat.d0.{color}" for color in METER_COLORS],
)
def sample_meter_forwarding(pattern, distance, color):
    pass


@CoverPoint(
    "sk.meter.lane_pair",
    xf=lambda first, second: f"{first}.{second}",
    bins=[f"{first}.{second}" for first in METER_COLORS for second in METER_COLORS],
)
def sample_meter_lane_pair(first, second):
    pass


@CoverPoint(
    "sk.meter.command_offset",
    xf=lambda op, offset: f"{op}.{offset}",
    bins=[f"{op}.{offset}" for op in ("read", "write", "reset") for offset in (-42, -41, -39, -38)],
)
def sample_meter_command_offset(op, offset):
    pass


@CoverPoint(
    "sk.meter.apply_offset",
    xf=lambda which, offset: f"{which}.{offset}",
    bins=[f"{which}.{offset}" for which in ("first", "second") for offset in (-2, -1, 0, 1)],
)
def sample_meter_apply_offset(which, offset):
    pass


@CoverPoint(
    "sk.meter.class_change",
    xf=lambda case: case,
    bins=[f"reset.d{distance}" for distance in range(1, 7)]
    + [f"sweep.{span}" for span in ("early", "window", "late")],
)
def sample_meter_class_change(case):
    pass


@CoverPoint(
    "sk.meter.bank_error",
    xf=lambda bank, bits: f"bank{bank}.{bits}",
    bins=[f"bank{bank}.{bits}" for bank in range(4) for bits in ("data", "tag")],
)
def sample_meter_bank_error(bank, bits):
    pass


@CoverPoint(
    "sk.meter.error",
    xf=lambda kind: kind,
    bins=[
        "key_corrected",
        "key_uncorrectable",
        "sweep_corrected",
        "sweep_uncorrectable",
        "command_uncorrectable",
        "action_uncorrectable",
    ],
)
def sample_meter_error(kind):
    pass


@CoverPoint(
    "sk.meter.after_uncorrectable",
    xf=lambda distance: f"d{distance}",
    bins=[f"d{distance}" for distance in range(1, 7)],
)
def sample_meter_after_uncorrectable(distance):
    pass


@CoverPoint(
    "sk.meter.unmetered",
    xf=lambda kind: kind,
    bins=["miss", "bad_key", "fail", "class0"],
)
def sample_meter_unmetered(kind):
    pass


def hits(name):
    return dict(coverage_db[name].detailed_coverage)


def require_bins(name, wanted, since=None):
    """Fails the test unless every wanted bin was sampled after the snapshot since."""
    before = since.get(name, {}) if since else {}
    now = hits(name)
    missing = [bin_name for bin_name in wanted if now.get(bin_name, 0) <= before.get(bin_name, 0)]
    assert not missing, f"cover point {name} missed bins {missing}"


def snapshot():
    return {name: hits(name) for name, item in coverage_db.items() if isinstance(item, CoverPoint)}


def export(test_name):
    folder = os.environ.get("SK_COVERAGE_DIR", ".")
    os.makedirs(folder, exist_ok=True)
    coverage_db.export_to_yaml(os.path.join(folder, f"coverage_{test_name}.yml"))
