from collections import Counter, deque

from pyuvm import uvm_component, uvm_subscriber

from . import coverage


class Scoreboard(uvm_component):
    """Pairs results with accepted keys in order and checks the TDATA and TUSER of
    each against the reference.

    The reference is asked for a key's expected result only when its result arrives,
    so a commit whose point falls in the key's acceptance cycle is already known.
    """

    def build_phase(self):
        self.key_export = uvm_subscriber.uvm_AnalysisImp("key_export", self, self.write_key)
        self.result_export = uvm_subscriber.uvm_AnalysisImp(
            "result_export", self, self.write_result
        )
        self.reference = None
        self.latency = None
        self.stalled = None
        self.pending = deque()
        self.accepted = []
        self.errors = []
        self.checked = 0
        self.exact_latency = 0
        self.latencies = Counter()
        self.kinds = Counter()
        self.listeners = []

    def write_key(self, accept):
        self.pending.append(accept)
        self.accepted.append(accept)

    def write_result(self, beat):
        if not self.pending:
            self.error(
                f"cycle {beat.cycle}: result {beat.tdata:#018x} (sideband {beat.tuser:#018x}) "
                "with no key in flight"
            )
            return
        accept = self.pending.popleft()
        latency = beat.cycle - accept.cycle
        self.latencies[latency] += 1
        if not self.stalled(accept.cycle, accept.cycle + self.latency):
            self.exact_latency += 1
            coverage.sample_result_latency("exact")
            if latency != self.latency:
                self.error(
                    f"key accepted in cycle {accept.cycle}: result after {latency} cycles "
                    f"with the port ready throughout, expected {self.latency}"
                )
        else:
            coverage.sample_result_latency("after_stall")
            if latency < self.latency:
                self.error(
                    f"key accepted in cycle {accept.cycle}: result after only {latency} cycles"
                )
        expected = self.reference.expected(accept)
        actual = self.reference.decode_result(beat.tdata, beat.tuser)
        if expected != actual:
            diff = ", ".join(
                f"{name} {actual.get(name)!r} expected {value!r}"
                for name, value in expected.items()
                if actual.get(name) != value
            )
            self.error(f"key accepted in cycle {accept.cycle} ({accept.tdata:#098x}): {diff}")
        self.checked += 1
        self.tally(expected)
        for listener in self.listeners:
            listener(accept, beat, expected, actual)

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

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= 20:
            self.logger.error(text)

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
