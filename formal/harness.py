import os
import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import cocotb

CLOCK_NS = 10


class CheckError(Exception):
    pass


def expect(condition, message):
    if not condition:
        raise CheckError(message)


class RandomBench:
    """Clock, reset and the cycle loop of a random-traffic run. Inputs are driven
    and outputs checked on the falling edge, by the check, stimulate and restart
    methods of the bench."""

    INPUTS = ()

    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
        self.cycle = 0

    def drive(self, name, value):
        getattr(self.dut, name).value = value

    def idle(self):
        for name in self.INPUTS:
            self.drive(name, 0)

    async def next_cycle(self):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1

    async def start(self):
        self.idle()
        self.drive("i_rst_n", 0)
        cocotb.start_soon(Clock(self.dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
        await self.reset(3)

    async def reset(self, cycles):
        self.idle()
        self.drive("i_rst_n", 0)
        for _ in range(cycles):
            await self.next_cycle()
        self.drive("i_rst_n", 1)
        await self.restart()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.next_cycle()
            self.check()
            self.stimulate()
