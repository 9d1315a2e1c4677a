import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CYCLES = 4000

# fakeram7 shapes, in the order the wrapper tries them
SHAPES = ((2048, 39), (256, 256), (64, 256), (256, 32), (256, 34), (128, 64))


def tile_depth(depth, width):
    """Rows of one tile under the wrapper's tiling rule, or depth in flops."""
    if depth * width <= 4096:
        return depth
    best = None
    for rows, cols in SHAPES:
        tiles = -(-depth // rows) * -(-width // cols)
        key = (tiles, tiles * rows * cols)
        if best is None or key < best[0]:
            best = (key, rows)
    return best[1]


def tile_edges(depth):
    edges = {0, depth - 1}
    for tile_depth in (32, 64, 128, 256, 2048):
        for row in range(tile_depth, depth, tile_depth):
            edges.update({row - 1, row})
    return sorted(edges)


@cocotb.test()
async def ram_1rw_against_dict(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    rng = random.Random(depth * 1000 + width)
    rows_per_tile = tile_depth(depth, width)
    dut.i_en.value = 0
    dut.i_row_enable.value = 0
    dut.i_we.value = 0
    dut.i_addr.value = 0
    dut.i_wdata.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())

    model = {}
    expected = None
    schedule = [("write", row) for row in tile_edges(depth)]
    reads = 0
    for _ in range(CYCLES):
        await FallingEdge(dut.i_clk)
        if expected is not None:
            assert int(dut.o_rdata.value) == expected, "read data or hold"

        if schedule:
            op, row = schedule.pop(0)
        else:
            choice = rng.random()
            if choice < 0.2:
                op, row = "idle", rng.randrange(depth)
            elif choice < 0.55 or not model:
                op, row = "write", rng.randrange(depth)
            else:
                op, row = "read", rng.choice(list(model))

        dut.i_en.value = int(op != "idle")
        dut.i_row_enable.value = (1 << (row // rows_per_tile)) if op != "idle" else 0
        dut.i_we.value = int(op == "write")
        dut.i_addr.value = row
        if op == "write":
            data = rng.getrandbits(width)
            dut.i_wdata.value = data
            model[row] = data
        else:
            dut.i_wdata.value = rng.getrandbits(width)
        if op == "read":
            expected = model[row]
            reads += 1
    assert reads > CYCLES // 4
