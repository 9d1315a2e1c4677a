import random
from collections import deque
from dataclasses import dataclass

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
from .clocking import cycle_now


class KeyItem(uvm_sequence_item):
    def __init__(self, name, key, tdata):
        super().__init__(name)
        self.key = key
        self.tdata = tdata


@dataclass
class KeyAccept:
    cycle: int
    key: object
    tdata: int


class KeySequence(uvm_sequence):
    def __init__(self, name, keys):
        super().__init__(name)
        self.keys = keys

    async def body(self):
        for index, (key, tdata) in enumerate(self.keys):
            item = KeyItem(f"key{index}", key, tdata)
            await self.start_item(item)
            await self.finish_item(item)


class KeyDriver(uvm_driver):
    def build_phase(self):
        self.dut = cocotb.top
        self.rng = random.Random(0)
        self.rate = 1.0

    def set_rate(self, rate, seed):
        self.rate = rate
        self.rng = random.Random(seed)

    async def run_phase(self):
        dut = self.dut
        dut.key_tvalid.value = 0
        while True:
            item = await self.seq_item_port.get_next_item()
            while self.rate < 1.0 and self.rng.random() >= self.rate:
                dut.key_tvalid.value = 0
                await RisingEdge(dut.clk)
            dut.key_tdata.value = item.tdata
            dut.key_tvalid.value = 1
            while True:
                await RisingEdge(dut.clk)
                if dut.key_tready.value == 1 and dut.rst_n.value == 1:
                    break
            dut.key_tvalid.value = 0
            self.seq_item_port.item_done()


ADMISSION_WINDOW = 8
ADMISSION_LIMIT = 7


class KeyMonitor(uvm_monitor):
    def build_phase(self):
        self.dut = cocotb.top
        self.ap = uvm_analysis_port("ap", self)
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

    async def run_phase(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = cycle_now()
            if dut.rst_n.value != 1:
                if dut.key_tready.value != 0:
                    self.errors.append(f"cycle {cycle}: key port ready during reset")
                self.count_block(cycle, 0)
                continue
            if dut.key_tvalid.value != 1 or dut.key_tready.value != 1:
                self.count_block(cycle, 0)
                continue
            self.count_block(cycle, 1)
            if len(self.recent) == ADMISSION_LIMIT and cycle - self.recent[0] < ADMISSION_WINDOW:
                self.errors.append(
                    f"cycle {cycle}: more than {ADMISSION_LIMIT} keys accepted in "
                    f"{ADMISSION_WINDOW} cycles"
                )
            self.recent.append(cycle)
            self.cycles.append(cycle)
            tdata = int(dut.key_tdata.value)
            self.accepted += 1
            key = self.decode(tdata) if self.decode else None
            self.ap.write(KeyAccept(cycle, key, tdata))


class KeyAgent(uvm_agent):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = KeyDriver("driver", self)
        self.monitor = KeyMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
