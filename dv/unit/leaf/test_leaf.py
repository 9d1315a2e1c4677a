import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import tree_ref as ref
from mem_bank import MEM_IDS, Memory, MemoryBank
from next_key import NextKey


class LeafBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.leaf_size = int(dut.LEAF_SIZE.value)
        self.depth = int(dut.DEPTH.value)
        self.slots = self.leaf_size * self.depth
        base = int(dut.MEM_ID_BASE.value)
        memories = [Memory(self.depth, ref.LEAF_DATA_W, base + c) for c in range(self.leaf_size)]
        columns = range(base, base + self.leaf_size)
        decoys = [other for other in range(MEM_IDS) if other not in columns]
        self.bank = MemoryBank(dut, memories, cmd_delay=0, status_delay=1, decoy_ids=decoys)
        self.bank.rng = self.rng
        self.expect = {}
        self.cycle = 0
        self.acted = 0
        self.hits = 0
        self.failures = 0
        self.checked = 0
        self.crossing = 0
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

    def place(self, slot):
        return slot % self.leaf_size, (slot // self.leaf_size) % self.depth

    def write_slot(self, slot, rule, action_index, valid=1):
        column, row = self.place(slot)
        self.bank.write(column, row, ref.leaf_slot(rule, action_index, valid))

    def model(self, key, pointer):
        found = []
        failed = False
        columns = set()
        slots = ref.leaf_slots(pointer, self.leaf_size, self.depth)
        for slot in slots:
            column, row = self.place(slot)
            columns.add(column)
            data, status = self.bank.key_read(column, row)
            if status == "uncorrectable":
                failed = True
                continue
            entry = ref.unpack(ref.LEAF_SLOT, data)
            rule = ref.unpack(ref.RULE, entry["rule"])
            if entry["valid"] and ref.rule_matches(rule, key):
                found.append((rule["prio"], rule["rule_id"], entry["action_index"]))
        if len({self.place(slot)[1] for slot in slots}) > 1:
            self.crossing += 1
        if failed:
            self.failures += 1
            return ref.failed(), columns
        best = ref.best_of(found)
        if best is None:
            return ref.miss(), columns
        self.hits += 1
        return ref.hit(best), columns

    async def step(self, key=None, pointer=None, valid=True, bad_key=False, error=False):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        self.bank.cycle = self.cycle

        want = self.expect.pop(self.cycle, None)
        if want is not None:
            got = ref.unpack(ref.TREE_RESULT, int(dut.o_result.value))
            assert got == want, f"cycle {self.cycle}: result {got}, want {want}"
            self.checked += 1
        self.bank.check()

        key, pointer, valid, bad_key, error = self.next_key.announce(key, pointer, valid, bad_key, error)
        dut.i_key_valid.value = int(valid)
        dut.i_bad_key.value = int(bad_key)
        dut.i_key.value = ref.pack(ref.KEY, key)
        dut.i_pointer.value = ref.pack(ref.POINTER, pointer)
        dut.i_error.value = int(error)

        act = valid and not bad_key and pointer["level"] == ref.LEVEL_LEAF
        expected = ref.miss()
        if error:
            expected = ref.failed()
        elif act:
            self.acted += 1
            expected, _ = self.model(key, pointer)
        self.expect[self.cycle + 5] = expected

        # a leaf read holds off maintenance on every column, read or not
        self.bank.drive()
        await self.bank.settle(set(range(self.leaf_size)) if act else set())

    async def flush(self, limit=400):
        for _ in range(limit):
            if self.bank.idle():
                break
            await self.step()
        else:
            raise AssertionError("maintenance queue did not drain")
        for _ in range(6):
            await self.step()

    def leaf(self, first, count):
        # address bits above the slot space must be ignored
        address = first + self.slots * self.rng.randrange((1 << 16) // self.slots)
        return ref.pointer(ref.LEVEL_LEAF, address, count)


@cocotb.test()
async def field_edges(dut):
    bench = LeafBench(dut, 31)
    await bench.reset()
    rng = bench.rng
    base = ref.ipv4_key(rng)

    # one rule a leaf, keys on both sides of each edge
    cases = []
    cases.append((ref.wildcard_rule(7, 70), [ref.random_key(rng) for _ in range(4)]))
    for length in (0, 1, 96, 97, 104, 120, 127, 128, 129, 255):
        rule = ref.wildcard_rule(1, length)
        rule["src_len"] = length
        rule["src_value"] = base["src_addr"] ^ (rng.getrandbits(128) & ~ref.prefix_mask(length))
        keys = [dict(base)]
        for bit in (128 - length, 127 - length, 0, 127):
            if 0 <= bit < 128:
                key = dict(base)
                key["src_addr"] ^= 1 << bit
                keys.append(key)
        cases.append((rule, keys))
        rule = dict(rule, dst_len=length, dst_value=base["dst_addr"], src_len=0)
        key = dict(base)
        key["dst_addr"] ^= 1 << (128 - min(max(length, 1), 128))
        cases.append((rule, [dict(base), key]))
    for field, low, high in (
        ("src_port", "src_port_lo", "src_port_hi"),
        ("dst_port", "dst_port_lo", "dst_port_hi"),
        ("frame_length", "length_lo", "length_hi"),
    ):
        for lo, hi in ((0, 0), (0xFFFF, 0xFFFF), (0, 0xFFFF), (100, 200), (200, 100), (1, 0xFFFE)):
            rule = dict(ref.wildcard_rule(2, 5), **{low: lo, high: hi})
            values = {0, 1, 0xFFFE, 0xFFFF, lo, hi, max(lo - 1, 0), min(hi + 1, 0xFFFF)}
            cases.append((rule, [dict(base, **{field: v}) for v in sorted(values)]))
    for field, value, mask in ref.MASKED_FIELDS:
        rule = dict(ref.wildcard_rule(3, 9), **{value: 0x25, mask: 0x2F})
        values = (0x25, 0x35, 0x24, 0x05, 0x00, 0x3F)
        cases.append((rule, [dict(base, **{field: v}) for v in values]))

    first_slot = rng.randrange(bench.slots)
    for start in range(0, len(cases), bench.slots):
        batch = cases[start : start + bench.slots]
        for offset, (rule, _) in enumerate(batch):
            bench.write_slot((first_slot + offset) % bench.slots, rule, offset)
        await bench.flush()
        for offset, (_, keys) in enumerate(batch):
            leaf = bench.leaf((first_slot + offset) % bench.slots, 1)
            for key in keys:
                await bench.step(key, leaf)
        await bench.flush()
    assert bench.hits > 60
    assert bench.checked - bench.hits > 40


@cocotb.test()
async def packing_and_counts(dut):
    bench = LeafBench(dut, 32)
    await bench.reset()
    rng = bench.rng
    key = ref.random_key(rng)

    # every slot holds a distinct matching rule, some of them turned off
    for slot in range(bench.slots):
        rule = ref.rule_near(rng, key, rule_id=slot & 0x7FFF)
        bench.write_slot(slot, rule, rng.getrandbits(16), valid=int(rng.random() < 0.9))
    await bench.flush(2 * bench.slots + 100)

    # each first slot, each count up to 15, and the slots at the end of the space
    starts = list(range(2 * bench.leaf_size)) + [bench.slots - k for k in range(1, bench.leaf_size + 1)]
    starts += [rng.randrange(bench.slots) for _ in range(8)]
    for first in starts:
        for count in range(16):
            await bench.step(key, bench.leaf(first, count))
    await bench.flush()
    assert bench.crossing > 50
    assert bench.hits > 100


@cocotb.test()
async def priority_order(dut):
    bench = LeafBench(dut, 33)
    await bench.reset()
    rng = bench.rng
    size = bench.leaf_size
    for trial in range(60):
        key = ref.random_key(rng)
        first = rng.randrange(bench.slots)
        prios = [rng.choice((5, 5, 5, 6, 0xFFFF, 0)) for _ in range(size)]
        rule_ids = rng.sample(range(1 << 15), size)
        if trial % 3 == 0:
            rule_ids.sort(reverse=True)
        for offset in range(size):
            rule = ref.wildcard_rule(prios[offset], rule_ids[offset])
            if rng.random() < 0.3:
                rule = ref.rule_near(rng, key, prios[offset], rule_ids[offset])
            bench.write_slot((first + offset) % bench.slots, rule, offset)
        await bench.flush()
        for count in (size, size + 1, 15, rng.randrange(1, size + 1)):
            await bench.step(key, bench.leaf(first, count))
            await bench.step(ref.random_key(rng), bench.leaf(first, count))
    await bench.flush()
    assert bench.hits > 200


@cocotb.test()
async def ecc_errors(dut):
    bench = LeafBench(dut, 34)
    await bench.reset()
    rng = bench.rng
    code_w = ref.code_width(ref.LEAF_DATA_W)
    key = ref.random_key(rng)
    for slot in range(bench.slots):
        bench.write_slot(slot, ref.wildcard_rule(rng.getrandbits(16), slot & 0x7FFF), slot)
    await bench.flush(2 * bench.slots + 100)

    cases = [[0], [499], [code_w - 1], [0, 1], [452, 483], [code_w - 2, code_w - 1]]
    cases += [[rng.randrange(code_w), rng.randrange(code_w)] for _ in range(4)]
    for positions in cases:
        slot = rng.randrange(bench.slots)
        rule = ref.wildcard_rule(rng.getrandbits(16), slot & 0x7FFF)
        column, row = bench.place(slot)
        bench.bank.inject(column, positions)
        bench.write_slot(slot, rule, slot)
        await bench.flush()

        # a leaf over the slot, one that ends just before it, and one that starts after it
        await bench.step(key, bench.leaf((slot - 2) % bench.slots, 4))
        await bench.step(key, bench.leaf(slot, 1))
        await bench.step(key, bench.leaf((slot - 3) % bench.slots, 3))
        await bench.step(key, bench.leaf((slot + 1) % bench.slots, bench.leaf_size - 1))
        await bench.step()

        # a scrub read writes a single error back corrected and leaves a double one
        bench.bank.read(column, row)
        await bench.flush()
        await bench.step(key, bench.leaf(slot, 1))
        await bench.step()

        bench.write_slot(slot, rule, slot)
        bench.bank.read(column, row)
        await bench.flush()
        await bench.step(key, bench.leaf(slot, 1))
        await bench.flush()
    double = sum(1 for p in cases if len(set(p)) == 2)
    assert bench.failures == 3 * double
    assert bench.bank.reports_checked == 2 * len(cases) + double
    assert bench.bank.outcomes["corrected"] == len(cases) - double
    assert bench.bank.outcomes["written_back"] == len(cases) - double
    assert bench.bank.outcomes["uncorrectable"] == double
    assert bench.bank.outcomes["ok"] == len(cases)


@cocotb.test()
async def pass_through_and_errors(dut):
    bench = LeafBench(dut, 35)
    await bench.reset()
    rng = bench.rng
    key = ref.random_key(rng)
    for slot in range(bench.slots):
        bench.write_slot(slot, ref.wildcard_rule(rng.getrandbits(16), slot & 0x7FFF), slot)
    await bench.flush(2 * bench.slots + 100)
    for _ in range(600):
        leaf = bench.leaf(rng.randrange(bench.slots), rng.randrange(16))
        choice = rng.randrange(5)
        if choice == 0:
            await bench.step(key, leaf, bad_key=True)
        elif choice == 1:
            await bench.step(key, leaf, valid=False)
        elif choice == 2:
            await bench.step(key, error=True)
        elif choice == 3:
            await bench.step(key, ref.pointer(rng.choice((0, 1, 2, 3, 8, 10, 15)), leaf["address"], 3))
        else:
            await bench.step(key, leaf)
    await bench.flush()
    assert bench.acted > 80


@cocotb.test()
async def maintenance_races_keys(dut):
    bench = LeafBench(dut, 36)
    await bench.reset()
    rng = bench.rng
    keys = [ref.random_key(rng) for _ in range(4)] + [ref.ipv4_key(rng) for _ in range(4)]
    hot = rng.randrange(bench.slots)
    window = 3 * bench.leaf_size
    for offset in range(window):
        bench.write_slot((hot + offset) % bench.slots, ref.rule_near(rng, rng.choice(keys)), offset)
    await bench.flush()

    for cycle in range(5000):
        for column, memory in enumerate(bench.bank.memories):
            if len(memory.queue) < 2 and rng.random() < 0.3:
                slot = (hot + rng.randrange(window)) % bench.slots
                if slot % bench.leaf_size != column:
                    continue
                if rng.random() < 0.75:
                    if rng.random() < 0.05:
                        bench.bank.inject(column, [rng.randrange(520)] * rng.choice((1, 2)))
                    rule = ref.rule_near(rng, rng.choice(keys), rng.randrange(4), rng.getrandbits(15))
                    bench.write_slot(slot, rule, rng.getrandbits(16), valid=int(rng.random() < 0.9))
                else:
                    bench.bank.read(column, bench.place(slot)[1])
        if cycle % 8 == 7 or rng.random() < 0.1:
            await bench.step()
            continue
        first = (hot + rng.randrange(window - bench.leaf_size)) % bench.slots
        await bench.step(rng.choice(keys), bench.leaf(first, rng.randrange(1, 16)))
    await bench.flush()
    bank = bench.bank
    dut._log.info(
        f"grants {bank.grants}, blocked {bank.blocked}, landed {bank.landed_checked}, "
        f"scrub outcomes {dict(bank.outcomes)}, reports {bank.reports_checked}, "
        f"decoys {bank.decoys}, scrub turns {bank.turns}"
    )
    assert bench.acted > 3000
    assert bench.bank.grants > 1000
    assert bench.bank.blocked > 300
    assert bench.bank.reads_checked > 200
