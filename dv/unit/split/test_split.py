import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import tree_ref as ref
from mem_bank import MEM_IDS, Memory, MemoryBank
from next_key import NextKey

FIELD_MAX = {
    ref.FIELD_SRC_ADDR: ref.ADDR_MAX,
    ref.FIELD_DST_ADDR: ref.ADDR_MAX,
    ref.FIELD_SRC_PORT: ref.PORT_MAX,
    ref.FIELD_DST_PORT: ref.PORT_MAX,
    ref.FIELD_PROTOCOL: 0xFF,
}
FIELD_NAME = {
    ref.FIELD_SRC_ADDR: "src_addr",
    ref.FIELD_DST_ADDR: "dst_addr",
    ref.FIELD_SRC_PORT: "src_port",
    ref.FIELD_DST_PORT: "dst_port",
    ref.FIELD_PROTOCOL: "protocol",
}
NONE_POINTER = ref.pointer(ref.LEVEL_NONE)


class SplitBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.depth = int(dut.DEPTH.value)
        self.level = ref.LEVEL_SPLIT0 + int(dut.LEVEL_INDEX.value)
        memory = Memory(self.depth, ref.SPLIT_DATA_W, int(dut.MEM_ID.value))
        mem_id = int(dut.MEM_ID.value)
        decoys = [other for other in range(MEM_IDS) if other != mem_id]
        self.bank = MemoryBank(dut, [memory], cmd_delay=0, status_delay=1, decoy_ids=decoys)
        self.bank.rng = self.rng
        self.expect = {}
        self.cycle = 0
        self.acted = 0
        self.checked = 0
        self.failures = 0
        self.children = [0, 0, 0, 0]
        self.next_key = NextKey(dut, self.rng)
        dut.i_rst_n.value = 0
        self.bank.idle_bus()
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())

    async def reset(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        dut.i_rst_n.value = 0
        dut.i_key_valid.value = 0
        dut.i_bad_key.value = 0
        dut.i_key.value = 0
        dut.i_pointer.value = 0
        dut.i_error.value = 0
        self.next_key.clear()
        self.bank.idle_bus()
        for _ in range(3):
            await FallingEdge(dut.i_clk)
            self.cycle += 1
        dut.i_rst_n.value = 1
        self.expect = {}
        while not int(dut.o_init_done.value):
            await self.step()

    def random_pointer(self):
        return self.next_key.random_pointer()

    async def step(self, key=None, pointer=None, valid=True, bad_key=False, error=False):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        self.bank.cycle = self.cycle

        want = self.expect.pop(self.cycle, None)
        if want is not None:
            got_pointer = ref.unpack(ref.POINTER, int(dut.o_pointer.value))
            got_error = int(dut.o_error.value)
            assert (got_pointer, got_error) == want, (
                f"cycle {self.cycle}: pointer {got_pointer} error {got_error}, want {want}"
            )
            self.checked += 1
        self.bank.check()

        key, pointer, valid, bad_key, error = self.next_key.announce(key, pointer, valid, bad_key, error)
        dut.i_key_valid.value = int(valid)
        dut.i_bad_key.value = int(bad_key)
        dut.i_key.value = ref.pack(ref.KEY, key)
        dut.i_pointer.value = ref.pack(ref.POINTER, pointer)
        dut.i_error.value = int(error)

        act = valid and not bad_key and pointer["level"] == self.level
        expected = (dict(pointer), int(error))
        if act:
            self.acted += 1
            data, status = self.bank.key_read(0, pointer["address"] % self.depth)
            if status == "uncorrectable":
                expected = (NONE_POINTER, 1)
                self.failures += 1
            else:
                node = ref.unpack(ref.SPLIT_NODE, data)
                child = ref.split_child(node, key)
                self.children[child] += 1
                expected = (ref.unpack(ref.POINTER, node[f"child{child}"]), 0)
        self.expect[self.cycle + 3] = expected

        self.bank.drive()
        await self.bank.settle({0} if act else set())
        return act

    async def flush(self, limit=200):
        for _ in range(limit):
            if self.bank.idle():
                break
            await self.step()
        else:
            raise AssertionError("maintenance queue did not drain")
        for _ in range(4):
            await self.step()

    def random_node(self, field=None):
        rng = self.rng
        if field is None:
            field = rng.randrange(8)
        top = FIELD_MAX.get(field, ref.ADDR_MAX)
        thresholds = [rng.randint(0, top) for _ in range(3)]
        if rng.random() < 0.8:
            thresholds.sort()
        children = [self.random_pointer() for _ in range(4)]
        return field, thresholds, children

    def write_node(self, row, node):
        self.bank.write(0, row, ref.split_node(*node))

    def key_at(self, field, value):
        key = ref.random_key(self.rng)
        if field in FIELD_NAME:
            key[FIELD_NAME[field]] = value
        return key

    def at_level(self, row):
        return ref.pointer(self.level, row + self.depth * self.rng.randrange(4), self.rng.randrange(16))


def edge_values(field, thresholds):
    top = FIELD_MAX.get(field, ref.ADDR_MAX)
    values = {0, top}
    for threshold in thresholds:
        values.update(v for v in (threshold - 1, threshold, threshold + 1) if 0 <= v <= top)
    return sorted(values)


@cocotb.test()
async def thresholds_and_fields(dut):
    bench = SplitBench(dut, 21)
    await bench.reset()
    rng = bench.rng

    # every field code, the reserved ones included, and both threshold ends
    plans = [
        (ref.FIELD_SRC_PORT, [0, 1000, ref.PORT_MAX]),
        (ref.FIELD_DST_PORT, [0, 0, 65534]),
        (ref.FIELD_SRC_PORT, [ref.PORT_MAX, ref.PORT_MAX, ref.PORT_MAX]),
        (ref.FIELD_PROTOCOL, [6, 17, 254]),
        (ref.FIELD_SRC_ADDR, [1, 1 << 127, ref.ADDR_MAX - 1]),
        (ref.FIELD_DST_ADDR, [0xFFFF << 32, (0xFFFF << 32) | 0x0A000000, (0xFFFF << 32) | 0xFFFFFFFF]),
        (ref.FIELD_DST_ADDR, [ref.ADDR_MAX, 5, 0]),
        (5, [0, 1, 2]),
        (6, [1, 2, 3]),
        (7, [ref.ADDR_MAX, ref.ADDR_MAX, ref.ADDR_MAX]),
    ]
    for field in range(5):
        plans.append(bench.random_node(field)[:2])
    batch = min(bench.depth, len(plans))
    slot = 0
    for first in range(0, len(plans), batch):
        nodes = {}
        rows = rng.sample(range(bench.depth), len(plans[first : first + batch]))
        for row, (field, thresholds) in zip(rows, plans[first : first + batch]):
            node = (field, thresholds, [bench.random_pointer() for _ in range(4)])
            nodes[row] = node
            bench.write_node(row, node)
        await bench.flush()

        for row, (field, thresholds, _) in nodes.items():
            for value in edge_values(field, thresholds):
                if slot % 8 == 7:
                    await bench.step()
                    slot += 1
                await bench.step(bench.key_at(field, value), bench.at_level(row))
                slot += 1
        await bench.flush()
    assert bench.checked > 150
    assert all(count > 0 for count in bench.children), bench.children


@cocotb.test()
async def pass_through(dut):
    bench = SplitBench(dut, 22)
    await bench.reset()
    rng = bench.rng
    for row in range(bench.depth):
        bench.write_node(row, bench.random_node())
    await bench.flush(2 * bench.depth + 50)

    # other levels, keys that are not valid, bad keys and earlier errors pass untouched
    for cycle in range(800):
        choice = rng.randrange(6)
        key = ref.random_key(rng)
        if choice == 0:
            await bench.step(key, bench.at_level(rng.randrange(bench.depth)))
        elif choice == 1:
            await bench.step(key, bench.at_level(rng.randrange(bench.depth)), bad_key=True)
        elif choice == 2:
            await bench.step(key, bench.at_level(rng.randrange(bench.depth)), valid=False)
        elif choice == 3:
            await bench.step(key, error=True)
        else:
            pointer = bench.random_pointer()
            await bench.step(key, pointer)
    await bench.flush()
    assert bench.acted > 100
    assert bench.checked > 700


@cocotb.test()
async def ecc_errors(dut):
    bench = SplitBench(dut, 23)
    await bench.reset()
    rng = bench.rng
    code_w = ref.code_width(ref.SPLIT_DATA_W)
    cases = [
        [0],
        [ref.SPLIT_DATA_W - 1],
        [code_w - 1],
        [390],
        [0, 1],
        [3, 200],
        [code_w - 2, code_w - 1],
        [rng.randrange(code_w), rng.randrange(code_w)],
    ]
    double = sum(1 for p in cases if len(set(p)) == 2)
    for positions in cases:
        row = rng.randrange(bench.depth)
        node = bench.random_node(rng.randrange(5))
        bench.bank.inject(0, positions)
        bench.write_node(row, node)
        await bench.flush()
        for _ in range(3):
            await bench.step(bench.key_at(node[0], rng.choice(node[1])), bench.at_level(row))
        await bench.step()

        # a scrub read writes a single error back corrected and leaves a double one
        bench.bank.read(0, row)
        await bench.flush()
        await bench.step(bench.key_at(node[0], node[1][0]), bench.at_level(row))
        await bench.flush()

        # a clean rewrite clears it
        bench.write_node(row, node)
        bench.bank.read(0, row)
        await bench.flush()
        await bench.step(bench.key_at(node[0], node[1][0]), bench.at_level(row))
        await bench.flush()
    assert bench.bank.injected == len(cases)
    assert bench.failures == 4 * double
    assert bench.bank.reports_checked == 3 * len(cases) + double
    assert bench.bank.outcomes["corrected"] == len(cases) - double
    assert bench.bank.outcomes["written_back"] == len(cases) - double
    assert bench.bank.outcomes["uncorrectable"] == double
    assert bench.bank.outcomes["ok"] == len(cases)


@cocotb.test()
async def maintenance_races_keys(dut):
    bench = SplitBench(dut, 24)
    await bench.reset()
    rng = bench.rng
    hot = rng.sample(range(bench.depth), min(8, bench.depth))
    for row in range(bench.depth):
        bench.write_node(row, bench.random_node(rng.randrange(5)))
    await bench.flush(2 * bench.depth + 50)

    fields = {}
    for cycle in range(4000):
        while len(bench.bank.memories[0].queue) < 3:
            row = rng.choice(hot)
            if rng.random() < 0.7:
                node = bench.random_node(rng.randrange(5))
                fields[row] = node
                if rng.random() < 0.1:
                    bench.bank.inject(0, [rng.randrange(600)] * rng.choice((1, 2)))
                bench.write_node(row, node)
            else:
                bench.bank.read(0, row)
        if cycle % 8 == 7 or rng.random() < 0.1:
            await bench.step()
            continue
        row = rng.choice(hot)
        node = fields.get(row)
        if node is None:
            key = ref.random_key(rng)
        else:
            key = bench.key_at(node[0], rng.choice(edge_values(node[0], node[1])))
        await bench.step(key, bench.at_level(row))
    await bench.flush()
    bank = bench.bank
    dut._log.info(
        f"grants {bank.grants}, blocked {bank.blocked}, landed {bank.landed_checked}, "
        f"scrub outcomes {dict(bank.outcomes)}, reports {bank.reports_checked}, "
        f"decoys {bank.decoys}, scrub turns {bank.turns}"
    )
    assert bench.acted > 2500
    assert bench.bank.grants > 400
    assert bench.bank.blocked > 300
    assert bench.bank.reads_checked > 100


@cocotb.test()
async def reset_mid_traffic(dut):
    bench = SplitBench(dut, 25)
    await bench.reset()
    rng = bench.rng
    row = rng.randrange(bench.depth)
    node = bench.random_node(ref.FIELD_SRC_PORT)
    bench.write_node(row, node)
    await bench.flush()
    for _ in range(5):
        await bench.step(bench.key_at(node[0], node[1][1]), bench.at_level(row))

    # reset with keys in flight: the memory sweeps again and no stale pointer is used
    bench.bank.reset()
    await bench.reset()
    await bench.step(bench.key_at(node[0], node[1][1]), bench.at_level(row))
    await bench.flush()
    assert bench.checked >= 1
