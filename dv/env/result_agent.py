import bisect
import random
from dataclasses import dataclass

import cocotb
from pyuvm import uvm_agent, uvm_analysis_port, uvm_component, uvm_monitor

from . import coverage
from .failure import port_error
from .sampling import RES_TREADY, RES_TVALID, RST_N, read_int


@dataclass
class ResultBeat:
    cycle: int
    tdata: int
    tuser: int
    tkeep: int


class ReadyDriver(uvm_component):
    # a pattern maps a cycle number to the ready level, and can be swapped at any time

    def build_phase(self):
        self.dut = cocotb.top
        self.ready = self.dut.res_tready
        self.level = None
        self.pattern = always_ready

    def drive(self, cycle, bits=None):
        """Sets the ready level of the cycle after ``cycle``, from the levels
        ``bits`` sampled in ``cycle`` (None before the first edge)."""
        level = 1 if self.pattern(cycle + 1) else 0
        # a write that changes nothing is left out, because each write costs
        # the simulator a callback
        if level != self.level or bits is None or bits[RES_TREADY] != "01"[level]:
            self.ready.value = level
            self.level = level


def always_ready(cycle):
    return True


def random_ready(probability, seed):
    rng = random.Random(seed)
    return lambda cycle: rng.random() < probability


def stalled_between(first, last, inner=always_ready):
    return lambda cycle: not first <= cycle <= last and inner(cycle)


class ResultMonitor(uvm_monitor):
    def build_phase(self):
        self.dut = cocotb.top
        self.ap = uvm_analysis_port("ap", self)
        self.tdata = self.dut.res_tdata
        self.tuser = self.dut.res_tuser
        self.tkeep = self.dut.res_tkeep
        self.held = None
        self.stalls = []
        self.stall_run = 0
        self.in_reset = False
        self.received = 0
        self.errors = []

    def sample(self, cycle, bits):
        """One cycle's levels, from the environment's sampler."""
        valid = bits[RES_TVALID] == "1"
        ready = bits[RES_TREADY] == "1"
        if not ready:
            self.stalls.append(cycle)
            self.stall_run += 1
        elif self.stall_run:
            coverage.sample_result_stall(self.stall_run)
            self.stall_run = 0
        if bits[RST_N] != "1":
            self.held = None
            if valid and self.in_reset:
                port_error(self.errors, f"cycle {cycle}: result valid during reset")
            self.in_reset = True
            return
        self.in_reset = False
        held = self.held
        beat = None
        if valid:
            beat = (read_int(self.tdata), read_int(self.tuser), read_int(self.tkeep))
        if held is not None and beat != held:
            port_error(self.errors, f"cycle {cycle}: result withdrawn or changed before its handshake")
        if not valid:
            self.held = None
            return
        if not ready:
            self.held = beat
            return
        self.held = None
        self.received += 1
        self.ap.write(ResultBeat(cycle, *beat))

    def stalled(self, first, last):
        """True if the result port was not ready in some cycle of [first, last]."""
        index = bisect.bisect_left(self.stalls, first)
        return index < len(self.stalls) and self.stalls[index] <= last


class ResultAgent(uvm_agent):
    def build_phase(self):
        self.ready = ReadyDriver("ready", self)
        self.monitor = ResultMonitor("monitor", self)
