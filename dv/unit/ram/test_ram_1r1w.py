import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CYCLES = 4000


def tile_edges(depth):
    edges = {0, depth - 1}
    for tile_depth in (32, 64, 128, 256, 2048):
        for row in range(tile_depth, depth, tile_depth):
            edges.update({row - 1, row})
    return sorted(edges)


@cocotb.test()
async def ram_1r1w_against_dict(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    rng = random.Random(depth * 1000 + width + 1)
    dut.i_re.value = 0
    dut.i_we.value = 0
    dut.i_raddr.value = 0
    dut.i_waddr.value = 0
    dut.i_wdata.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())

    model = {}
    expected = None
    preload = tile_edges(depth)
    collisions = 0
    for _ in range(CYCLES):
        await FallingEdge(dut.i_clk)
        if expected is not None:
            assert int(dut.o_rdata.value) == expected, "read data or hold"

        read = bool(model) and not preload and rng.random() < 0.7
        raddr = rng.choice(list(model)) if read else rng.randrange(depth)
        if preload:
            write, waddr = True, preload.pop(0)
        else:
            write = rng.random() < 0.6
            collide = read and rng.random() < 0.3
            waddr = raddr if collide else rng.randrange(depth)
        data = rng.getrandbits(width)

        dut.i_re.value = int(read)
        dut.i_raddr.value = raddr
        dut.i_we.value = int(write)
        dut.i_waddr.value = waddr
        dut.i_wdata.value = data

        # a read in the write cycle of its row sees the old data
        if read:
            expected = model[raddr]
            collisions += int(write and waddr == raddr)
        if write:
            model[waddr] = data
    assert collisions > 50
