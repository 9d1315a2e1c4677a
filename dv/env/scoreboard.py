from collections import Counter, deque

from pyuvm import uvm_component, uvm_subscriber

from skmodel.meter import COLOR_NAMES as COLORS

from . import coverage
from .failure import scoreboard_error
from .result_agent import ResultBeat

RESULT_BITS = 64
RESULT_MASK = (1 << RESULT_BITS) - 1
RESULT_KEEP_BITS = RESULT_BITS // 8
RESULT_LANE_KEEP = (1 << RESULT_KEEP_BITS) - 1


class Scoreboard(uvm_component):
    """Pairs result beats with accepted key beats in order and checks the TDATA,
    TUSER and TKEEP of every lane against the reference.

    A beat whose lanes are all empty gives no result beat and is only recorded.
    The reference is told of every beat when it is accepted and asked for a
    key's expected result only when its result arrives, so a commit whose
    point falls in the key's acceptance cycle, and every meter command ordered
    before the key, is already known.
    """

    def build_phase(self):
        self.key_export = uvm_subscriber.uvm_AnalysisImp("key_export", self, self.write_key)
        self.result_export = uvm_subscriber.uvm_AnalysisImp(
            "result_export", self, self.write_result
        )
        self.reference = None
        self.lanes = 1
        self.latency = None
        self.stalled = None
        self.pending = deque()
        self.accepted = []
        self.lane_accepts = []
        self.empty_beats = []
        self.errors = []
        self.checked = 0
        self.exact_latency = 0
        self.latencies = Counter()
        self.kinds = Counter()
        self.listeners = []

    def write_key(self, accept):
        if accept.empty:
            self.empty_beats.append(accept)
            return
        self.pending.append(accept)
        self.accepted.append(accept)
        self.lane_accepts.extend(accept.lanes)
        if self.reference is not None:
            self.reference.key_accepted(accept)

    def write_result(self, beat):
        if not self.pending:
            self.error(
                f"cycle {beat.cycle}: result {beat.tdata:#x} (sideband {beat.tuser:#x}, "
                f"keep {beat.tkeep:#x}) with no key in flight"
            )
            return
        accept = self.pending.popleft()
        latency = beat.cycle - accept.cycle
        # latencies count results, so a beat of two keys counts twice
        results = len(accept.lanes)
        self.latencies[latency] += results
        if not self.stalled(accept.cycle, accept.cycle + self.latency):
            self.exact_latency += results
            coverage.sample_result_latency("exact")
            if latency != self.latency:
                self.error(
                    f"beat accepted in cycle {accept.cycle}: result after {latency} cycles "
                    f"with the port ready throughout, expected {self.latency}"
                )
        else:
            coverage.sample_result_latency("after_stall")
            if latency < self.latency:
                self.error(
                    f"beat accepted in cycle {accept.cycle}: result after only {latency} cycles"
                )
        present = {item.lane: item for item in accept.lanes}
        winners = []
        for lane in range(self.lanes):
            view = ResultBeat(
                beat.cycle,
                beat.tdata >> lane * RESULT_BITS & RESULT_MASK,
                beat.tuser >> lane * RESULT_BITS & RESULT_MASK,
                beat.tkeep >> lane * RESULT_KEEP_BITS & RESULT_LANE_KEEP,
            )
            item = present.get(lane)
            if item is None:
                if (view.tdata, view.tuser, view.tkeep) != (0, 0, 0):
                    self.error(
                        f"beat accepted in cycle {accept.cycle}: empty lane {lane} gave TDATA "
                        f"{view.tdata:#x}, TUSER {view.tuser:#x}, TKEEP {view.tkeep:#x}"
                    )
                continue
            expected = self.check_lane(accept, item, view)
            if expected["hit"]:
                winners.append(expected["rule_id"])
        if len(winners) > 1 and len(set(winners)) == 1:
            coverage.sample_lanes_same_rule("both_lanes")

    def check_lane(self, accept, item, view):
        where = f"key accepted in cycle {accept.cycle}"
        if self.lanes > 1:
            where += f" in lane {item.lane}"
        if view.tkeep != RESULT_LANE_KEEP:
            self.error(f"{where}: result TKEEP {view.tkeep:#x}, expected {RESULT_LANE_KEEP:#x}")
        expected = self.reference.expected(item)
        actual = self.reference.decode_result(view.tdata, view.tuser)
        if isinstance(expected, list):
            # a meter state the specification leaves open: any allowed result, which then narrows it
            if actual in expected:
                self.reference.observe(item, actual)
                expected = actual
            else:
                where += f" (none of {len(expected)} results the open meter state allows)"
                expected = expected[0]
        if expected != actual:
            diff = ", ".join(
                f"{name} {actual.get(name)!r} expected {value!r}"
                for name, value in expected.items()
                if actual.get(name) != value
            )
            self.error(f"{where} ({item.tdata:#098x}): {diff}")
        self.checked += 1
        self.tally(expected)
        for listener in self.listeners:
            listener(item, view, expected, actual)
        return expected

    def tally(self, expected):
        self.kinds["results"] += 1
        if expected["err_bad_key"]:
            self.kinds["bad_key"] += 1
        elif expected["err_uncorrectable"]:
            self.kinds["uncorrectable"] += 1
        else:
            if expected["hit"]:
                self.kinds["hit"] += 1
                self.kinds["spill_hit"] += expected["spill_hit"]
            else:
                self.kinds["miss"] += 1
            self.kinds["route_hit" if expected["route_hit"] else "route_miss"] += 1
            if expected["metered"]:
                self.kinds[COLORS[expected["color"]]] += 1

    def error(self, text):
        self.logger.error(text)
        scoreboard_error(self.errors, text)

    def flush(self):
        dropped = len(self.pending)
        self.pending.clear()
        return dropped

    def check_phase(self):
        if self.pending:
            self.error(
                f"{len(self.pending)} keys never got a result, first accepted in "
                f"cycle {self.pending[0].cycle}"
            )
        assert not self.errors, f"{len(self.errors)} scoreboard errors, first: {self.errors[0]}"
