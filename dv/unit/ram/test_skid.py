import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly


async def run(dut, cycles, valid_rate, ready_rate, seed):
    width = int(dut.WIDTH.value)
    rng = random.Random(seed)
    dut.i_rst_n.value = 0
    dut.i_valid.value = 0
    dut.i_ready.value = 0
    dut.i_data.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    sent = []
    received = []
    pending = None
    for _ in range(cycles):
        await FallingEdge(dut.i_clk)
        if pending is None and rng.random() < valid_rate:
            pending = rng.getrandbits(width)
        ready = int(rng.random() < ready_rate)
        dut.i_valid.value = int(pending is not None)
        dut.i_data.value = pending if pending is not None else 0
        dut.i_ready.value = ready
        await ReadOnly()
        if pending is not None and int(dut.o_ready.value):
            sent.append(pending)
            pending = None
        if int(dut.o_valid.value) and ready:
            received.append(int(dut.o_data.value))
    assert received == sent[: len(received)]
    assert len(sent) - len(received) <= 2
    return sent, received


@cocotb.test()
async def random_backpressure(dut):
    sent, _ = await run(dut, 4000, 0.6, 0.5, 1)
    assert len(sent) > 1500


@cocotb.test()
async def full_rate(dut):
    _, received = await run(dut, 1000, 1.0, 1.0, 2)
    assert len(received) >= 997
