import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge
from pyuvm import (
    uvm_agent,
    uvm_analysis_port,
    uvm_driver,
    uvm_monitor,
    uvm_sequence,
    uvm_sequence_item,
    uvm_sequencer,
)

from . import coverage
from .failure import port_error
from .sampling import KEY_TREADY, KEY_TVALID, RST_N, is_high, read_int


KEY_BITS = 384
KEY_KEEP_BITS = KEY_BITS // 8
LANE_KEEP = (1 << KEY_KEEP_BITS) - 1

LANE_KEY = "key"
LANE_EMPTY = "empty"
LANE_MALFORMED = "malformed"


def lane_count(dut):
    try:
        return int(dut.LANES.value)
    except AttributeError:
        return 1


def full_keep(lanes):
    return (1 << lanes * KEY_KEEP_BITS) - 1


def lane_kind(keep):
    if keep == LANE_KEEP:
        return LANE_KEY
    return LANE_EMPTY if keep == 0 else LANE_MALFORMED


class KeyItem(uvm_sequence_item):
    """One beat. ``tkeep`` None keeps every byte of every lane."""

    def __init__(self, name, key, tdata, tkeep=None):
        super().__init__(name)
        self.key = key
        self.tdata = tdata
        self.tkeep = tkeep


@dataclass
class LaneAccept:
    """One lane of an accepted beat that is not empty."""

    cycle: int
    lane: int
    kind: str
    key: object
    tdata: int
    keep: int


@dataclass
class KeyAccept:
    """An accepted beat; ``key`` and ``tdata`` are those of lane 0."""

    cycle: int
    key: object
    tdata: int
    keep: int = LANE_KEEP
    lanes: list = field(default_factory=list)

    @property
    def empty(self):
        return not self.lanes


class KeySequence(uvm_sequence):
    """Beats given as (key, tdata) with every byte kept, or (key, tdata, tkeep)."""

    def __init__(self, name, keys):
        super().__init__(name)
        self.keys = keys

    async def body(self):
        for index, beat in enumerate(self.keys):
            item = KeyItem(f"key{index}", *beat)
            await self.start_item(item)
            await self.finish_item(item)


class KeyDriver(uvm_driver):
    def build_phase(self):
        self.dut = cocotb.top
        self.rng = random.Random(0)
        self.rate = 1.0
        self.keep = full_keep(lane_count(self.dut))

    def set_rate(self, rate, seed):
        self.rate = rate
        self.rng = random.Random(seed)

    async def run_phase(self):
        dut = self.dut
        valid = dut.key_tvalid
        tdata = dut.key_tdata
        tkeep = dut.key_tkeep
        ready = dut.key_tready
        rst_n = dut.rst_n
        edge = RisingEdge(dut.clk)
        valid.value = 0
        while True:
            item = await self.seq_item_port.get_next_item()
            while self.rate < 1.0 and self.rng.random() >= self.rate:
                valid.value = 0
                await edge
            tdata.value = item.tdata
            tkeep.value = self.keep if item.tkeep is None else item.tkeep
            valid.value = 1
            while True:
                await edge
                if is_high(ready) and is_high(rst_n):
                    break
            valid.value = 0
            self.seq_item_port.item_done()


ADMISSION_WINDOW = 8
ADMISSION_LIMIT = 7


class KeyMonitor(uvm_monitor):
    def build_phase(self):
        self.dut = cocotb.top
        self.ap = uvm_analysis_port("ap", self)
        self.tdata = self.dut.key_tdata
        self.tkeep = self.dut.key_tkeep
        self.lanes = lane_count(self.dut)
        self.decode = None
        self.accepted = 0
        self.cycles = []
        self.errors = []
        self.recent = deque(maxlen=ADMISSION_LIMIT)
        self.block = 0
        self.block_count = 0

    def count_block(self, cycle, accepted):
        block = cycle // ADMISSION_WINDOW
        if block != self.block:
            coverage.sample_key_window(self.block_count)
            self.block = block
            self.block_count = 0
        self.block_count += accepted

    def sample(self, cycle, bits):
        """One cycle's levels, from the environment's sampler."""
        if bits[RST_N] != "1":
            if bits[KEY_TREADY] != "0":
                port_error(self.errors, f"cycle {cycle}: key port ready during reset")
            self.count_block(cycle, 0)
            return
        if bits[KEY_TVALID] != "1" or bits[KEY_TREADY] != "1":
            self.count_block(cycle, 0)
            return
        self.count_block(cycle, 1)
        if len(self.recent) == ADMISSION_LIMIT and cycle - self.recent[0] < ADMISSION_WINDOW:
            port_error(
                self.errors,
                f"cycle {cycle}: more than {ADMISSION_LIMIT} keys accepted in "
                f"{ADMISSION_WINDOW} cycles",
            )
        self.recent.append(cycle)
        self.cycles.append(cycle)
        self.accepted += 1
        self.ap.write(self.beat(cycle, read_int(self.tdata), read_int(self.tkeep)))

    def beat(self, cycle, tdata, tkeep):
        lanes = []
        first = None
        for lane in range(self.lanes):
            lane_data = tdata >> lane * KEY_BITS & (1 << KEY_BITS) - 1
            keep = tkeep >> lane * KEY_KEEP_BITS & LANE_KEEP
            key = self.decode(lane_data) if self.decode else None
            if lane == 0:
                first = key
            kind = lane_kind(keep)
            if kind != LANE_EMPTY:
                lanes.append(LaneAccept(cycle, lane, kind, key, lane_data, keep))
        accept = KeyAccept(cycle, first, tdata & (1 << KEY_BITS) - 1, tkeep & LANE_KEEP, lanes)
        coverage.sample_lane_pattern(lane_pattern(accept, self.lanes))
        return accept


def lane_pattern(accept, lanes):
    """Bin of sk.lanes.pattern for an accepted beat."""
    if any(item.kind == LANE_MALFORMED for item in accept.lanes):
        return "mixed_keep"
    present = [item.lane for item in accept.lanes]
    if not present:
        return "none"
    if len(present) == lanes and lanes > 1:
        return "both"
    return f"lane{present[0]}"


class KeyAgent(uvm_agent):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = KeyDriver("driver", self)
        self.monitor = KeyMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
