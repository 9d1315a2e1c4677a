import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly


@cocotb.test()
async def fifo_against_deque(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    rng = random.Random(depth * 100 + width)
    dut.i_rst_n.value = 0
    dut.i_push.value = 0
    dut.i_pop.value = 0
    dut.i_data.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    model = deque()
    pushes = pops = full_seen = 0
    for cycle in range(5000):
        await FallingEdge(dut.i_clk)
        assert int(dut.o_count.value) == len(model), f"cycle {cycle}: count"
        assert int(dut.o_full.value) == int(len(model) == depth), f"cycle {cycle}: full"
        assert int(dut.o_empty.value) == int(not model), f"cycle {cycle}: empty"
        if model:
            assert int(dut.o_data.value) == model[0], f"cycle {cycle}: head"

        # drift between filling and draining so both ends are reached
        bias = 0.7 if (cycle // 300) % 2 == 0 else 0.3
        push = len(model) < depth and rng.random() < bias
        pop = bool(model) and rng.random() < 1 - bias
        data = rng.getrandbits(width)
        dut.i_push.value = int(push)
        dut.i_pop.value = int(pop)
        dut.i_data.value = data
        await ReadOnly()
        full_seen += int(len(model) == depth)
        if pop:
            model.popleft()
            pops += 1
        if push:
            model.append(data)
            pushes += 1
    assert full_seen > 0 and pops > 1000 and pushes > 1000
