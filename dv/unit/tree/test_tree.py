import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import tree_ref as ref
from mem_bank import MEM_IDS, Memory, MemoryBank

TREE_MEMS = 16
LOCAL_CUT0 = 0
LOCAL_SPLIT0 = 2
LOCAL_LEAF0 = 8
LEVELS = 2 + ref.SPLIT_LEVELS
RESULT_DELAY = 3 * LEVELS + 5


def next_power(value):
    power = 1
    while power < value:
        power *= 2
    return power


class Walk:
    """One key on its way down the tree, level by level."""

    def __init__(self, key, descriptor, valid, bad_key, start):
        self.key = key
        self.valid = valid
        self.bad_key = bad_key
        self.start = start
        self.error = False
        self.pointer = ref.unpack(ref.POINTER, descriptor["pointer"])
        self.param = ref.unpack(ref.CUT_PARAM, descriptor.get("param", 0))
        if not descriptor["valid"]:
            self.pointer = ref.pointer(ref.LEVEL_NONE)
        self.result = ref.miss()
        self.levels = []


class TreeBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.index = int(dut.TREE_INDEX.value)
        trees = int(dut.TREES.value)
        self.leaf_size = int(dut.LEAF_SIZE.value)
        share = int(dut.RULES.value) // next_power(trees)
        self.depths = [share, 2 * share] + [share // 8] * ref.SPLIT_LEVELS
        self.depths += [2 * share // self.leaf_size] * self.leaf_size
        self.depths += [0] * (TREE_MEMS - len(self.depths))
        self.leaf_depth = self.depths[LOCAL_LEAF0]
        self.slots = self.leaf_depth * self.leaf_size
        data_w = [ref.CUT_DATA_W] * 2 + [ref.SPLIT_DATA_W] * ref.SPLIT_LEVELS
        data_w += [ref.LEAF_DATA_W] * 8
        memories = [
            Memory(depth, width, TREE_MEMS * self.index + local)
            for local, (depth, width) in enumerate(zip(self.depths, data_w))
        ]
        # commands to other pipelines and to the action memory pass the tree by
        decoys = [mem_id for mem_id in range(MEM_IDS) if mem_id // TREE_MEMS != self.index]
        # the pipeline registers key reports once more on the way out, to match
        # the latency of the scrub status
        self.bank = MemoryBank(
            dut, memories, cmd_delay=2, status_delay=2, report_delay=3, decoy_ids=decoys
        )
        self.bank.rng = self.rng
        self.walks = []
        self.results = {}
        self.cycle = 0
        self.checked = 0
        self.hits = 0
        self.failures = 0
        self.level_reads = [0] * (LEVELS + 1)
        dut.i_rst_n.value = 0
        self.idle_key()
        self.bank.idle_bus()
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())

    def idle_key(self):
        self.dut.i_key_valid.value = 0
        self.dut.i_bad_key.value = 0
        self.dut.i_key.value = 0
        self.dut.i_desc.value = 0

    async def reset(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        dut.i_rst_n.value = 0
        self.idle_key()
        self.bank.idle_bus()
        for _ in range(3):
            await FallingEdge(dut.i_clk)
            self.cycle += 1
        dut.i_rst_n.value = 1
        self.walks = []
        self.results = {}
        while not int(dut.o_init_done.value):
            await self.step()

    # the walk, one level per three cycles, on the rows of that cycle

    def advance(self, walk, level):
        memory_reads = set()
        key = walk.key
        pointer = walk.pointer
        active = walk.valid and not walk.bad_key
        if level < 2:
            code = ref.LEVEL_CUT0 + level
        elif level < LEVELS:
            code = ref.LEVEL_SPLIT0 + level - 2
        else:
            code = ref.LEVEL_LEAF
        if not active or pointer["level"] != code:
            if level == LEVELS and walk.valid and walk.error:
                walk.result = ref.failed()
            return memory_reads
        self.level_reads[level] += 1

        if level < 2:
            local = LOCAL_CUT0 + level
            row = (pointer["address"] + ref.cut_index(walk.param, key)) % self.depths[local]
            data, status = self.bank.key_read(local, row)
            memory_reads.add(local)
            if status == "uncorrectable":
                walk.error = True
                walk.pointer = ref.pointer(ref.LEVEL_NONE)
            else:
                word = ref.unpack(ref.CUT_WORD, data)
                walk.pointer = ref.unpack(ref.POINTER, word["pointer"])
                walk.param = ref.unpack(ref.CUT_PARAM, word["param"])
            walk.levels.append((local, row, status))
        elif level < LEVELS:
            local = LOCAL_SPLIT0 + level - 2
            row = pointer["address"] % self.depths[local]
            data, status = self.bank.key_read(local, row)
            memory_reads.add(local)
            if status == "uncorrectable":
                walk.error = True
                walk.pointer = ref.pointer(ref.LEVEL_NONE)
            else:
                node = ref.unpack(ref.SPLIT_NODE, data)
                child = ref.split_child(node, key)
                walk.pointer = ref.unpack(ref.POINTER, node[f"child{child}"])
            walk.levels.append((local, row, status))
        else:
            # a leaf read holds off maintenance on every column, read or not
            memory_reads.update(LOCAL_LEAF0 + column for column in range(self.leaf_size))
            found = []
            failed = False
            for slot in ref.leaf_slots(pointer, self.leaf_size, self.leaf_depth):
                local = LOCAL_LEAF0 + slot % self.leaf_size
                row = slot // self.leaf_size
                data, status = self.bank.key_read(local, row)
                memory_reads.add(local)
                if status == "uncorrectable":
                    failed = True
                    continue
                entry = ref.unpack(ref.LEAF_SLOT, data)
                rule = ref.unpack(ref.RULE, entry["rule"])
                if entry["valid"] and ref.rule_matches(rule, key):
                    found.append((rule["prio"], rule["rule_id"], entry["action_index"]))
            best = ref.best_of(found)
            if failed:
                walk.result = ref.failed()
            elif best is not None:
                walk.result = ref.hit(best)
        return memory_reads

    async def step(self, key=None, descriptor=None, valid=True, bad_key=False):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        self.bank.cycle = self.cycle

        want = self.results.pop(self.cycle, ref.miss())
        got = ref.unpack(ref.TREE_RESULT, int(dut.o_result.value))
        assert got == want, f"cycle {self.cycle}: result {got}, want {want}"
        self.checked += 1
        self.hits += got["hit"]
        self.failures += got["uncorrectable"]
        self.bank.check()

        # the key driven now is in the first cut stage next cycle
        reads = set()
        for walk in self.walks:
            age = self.cycle - walk.start
            if age >= 0 and age % 3 == 0 and age // 3 <= LEVELS:
                reads |= self.advance(walk, age // 3)
                if age // 3 == LEVELS:
                    self.results[walk.start + RESULT_DELAY] = walk.result
        self.walks = [walk for walk in self.walks if self.cycle - walk.start < 3 * LEVELS]

        if key is None:
            self.idle_key()
        else:
            dut.i_key_valid.value = int(valid)
            dut.i_bad_key.value = int(bad_key)
            dut.i_key.value = ref.pack(ref.KEY, key)
            dut.i_desc.value = ref.pack(ref.DESCRIPTOR, descriptor)
            self.walks.append(Walk(key, descriptor, valid, bad_key, self.cycle + 1))

        self.bank.drive()
        await self.bank.settle(reads)

    async def flush(self, limit=3000):
        for _ in range(limit):
            if self.bank.idle():
                break
            await self.step()
        else:
            raise AssertionError("maintenance queue did not drain")
        for _ in range(RESULT_DELAY + 2):
            await self.step()

    # a random image that most keys of the pool can walk through

    def random_param(self):
        rng = self.rng
        return {
            "src_shift": rng.choice((0, 8, 24, 96, rng.randrange(128))),
            "src_bits": rng.randrange(12),
            "dst_shift": rng.choice((0, 4, 32, 120, rng.randrange(128))),
            "dst_bits": rng.randrange(12),
        }

    def random_pointer(self, level):
        rng = self.rng
        if level == ref.LEVEL_LEAF:
            return ref.pointer(level, rng.getrandbits(16), rng.choice((1, 2, 3, 5, 8, 8, 0, 12)))
        return ref.pointer(level, rng.getrandbits(16), rng.randrange(16))

    def next_level(self, after):
        """A deeper level for most rows, and now and then one that ends in a miss."""
        rng = self.rng
        if rng.random() < 0.06:
            return rng.choice((ref.LEVEL_NONE, after, ref.LEVEL_CUT0, 10, 15))
        if rng.random() < 0.15:
            return ref.LEVEL_LEAF
        choices = list(range(after + 1, ref.LEVEL_LEAF + 1))
        return choices[0] if rng.random() < 0.6 else rng.choice(choices)

    def cut_row(self, level):
        target = self.next_level(level)
        param = self.random_param() if target in (ref.LEVEL_CUT0, ref.LEVEL_CUT1) else {}
        return ref.cut_word(self.random_pointer(target), param)

    def split_row(self, level, keys):
        rng = self.rng
        field = rng.choice((0, 0, 1, 1, 2, 3, 4, 5, 7))
        names = {0: "src_addr", 1: "dst_addr", 2: "src_port", 3: "dst_port", 4: "protocol"}
        if field in names:
            thresholds = sorted(rng.choice(keys)[names[field]] + rng.randint(-1, 1) for _ in range(3))
            top = ref.ADDR_MAX if field < 2 else (0xFF if field == 4 else ref.PORT_MAX)
            thresholds = [min(max(t, 0), top) for t in thresholds]
        else:
            thresholds = [rng.getrandbits(128) for _ in range(3)]
        children = [self.random_pointer(self.next_level(level)) for _ in range(4)]
        return ref.split_node(field, thresholds, children)

    def leaf_row(self, keys):
        rng = self.rng
        rule = ref.rule_near(rng, rng.choice(keys), rng.randrange(64), rng.getrandbits(15))
        return ref.leaf_slot(rule, rng.getrandbits(16), int(rng.random() < 0.95))

    def image_row(self, local, keys):
        if local < LOCAL_SPLIT0:
            return self.cut_row(ref.LEVEL_CUT0 + local)
        if local < LOCAL_LEAF0:
            return self.split_row(ref.LEVEL_SPLIT0 + local - LOCAL_SPLIT0, keys)
        return self.leaf_row(keys)

    def load_cycles(self):
        # one row in flight per memory and one command a cycle on the bus
        return max(6 * max(self.depths), sum(self.depths)) + 200

    def load_image(self, keys):
        for local, depth in enumerate(self.depths):
            for row in range(depth):
                self.bank.write(local, row, self.image_row(local, keys))

    def descriptor(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.05:
            return {"valid": 0, "pointer": ref.pack(ref.POINTER, self.random_pointer(ref.LEVEL_CUT0))}
        if choice < 0.8:
            level = ref.LEVEL_CUT0
        elif choice < 0.9:
            level = ref.LEVEL_CUT1
        else:
            level = rng.choice((ref.LEVEL_SPLIT0, ref.LEVEL_SPLIT0 + 3, ref.LEVEL_LEAF, 0, 12))
        return {
            "valid": 1,
            "region": rng.getrandbits(7),
            "param": ref.pack(ref.CUT_PARAM, self.random_param()),
            "pointer": ref.pack(ref.POINTER, self.random_pointer(level)),
        }

    async def traffic(self, keys, cycles, background=None):
        rng = self.rng
        for cycle in range(cycles):
            if background is not None:
                background()
            if cycle % 8 == 7 or rng.random() < 0.05:
                await self.step()
                continue
            key = dict(rng.choice(keys))
            if rng.random() < 0.2:
                key = ref.random_key(rng)
            # the root stage hands no descriptor to a bad key
            choice = rng.random()
            valid = choice > 0.03
            bad_key = 0.03 <= choice < 0.06
            descriptor = self.descriptor()
            if bad_key or not valid:
                descriptor["valid"] = 0
            await self.step(key, descriptor, valid=valid, bad_key=bad_key)


def key_pool(rng, count=12):
    keys = []
    for index in range(count):
        key = ref.ipv4_key(rng) if index % 2 else ref.random_key(rng)
        key["src_port"] = rng.choice((0, 53, 443, ref.PORT_MAX, rng.getrandbits(16)))
        keys.append(key)
    return keys


@cocotb.test()
async def walks_on_random_image(dut):
    bench = TreeBench(dut, 41)
    await bench.reset()
    keys = key_pool(bench.rng)
    bench.load_image(keys)
    await bench.flush(bench.load_cycles())
    await bench.traffic(keys, 4000)
    await bench.flush()
    dut._log.info(f"level reads {bench.level_reads}, hits {bench.hits}")
    assert all(reads > 20 for reads in bench.level_reads), bench.level_reads
    assert bench.hits > 80, bench.hits
    assert bench.failures == 0


@cocotb.test()
async def rewrites_during_traffic(dut):
    bench = TreeBench(dut, 42)
    await bench.reset()
    rng = bench.rng
    keys = key_pool(rng)
    bench.load_image(keys)
    await bench.flush(bench.load_cycles())

    def rewrite():
        for local, memory in enumerate(bench.bank.memories):
            if memory.depth == 0 or memory.queue or rng.random() > 0.2:
                continue
            row = rng.randrange(memory.depth)
            if rng.random() < 0.2:
                bench.bank.read(local, row)
                continue
            if rng.random() < 0.04:
                bench.bank.inject(local, [rng.randrange(520) for _ in range(rng.choice((1, 2)))])
            bench.bank.write(local, row, bench.image_row(local, keys))

    await bench.traffic(keys, 5000, rewrite)
    await bench.flush()
    bank = bench.bank
    dut._log.info(
        f"grants {bank.grants}, blocked {bank.blocked}, landed {bank.landed_checked}, "
        f"scrub outcomes {dict(bank.outcomes)}, reports {bank.reports_checked}, "
        f"decoys {bank.decoys}, scrub turns {bank.turns}"
    )
    assert bench.bank.grants > 3000
    assert bench.bank.injected > 20
    assert bench.bank.reports_checked > 0
    assert bench.hits > 100


@cocotb.test()
async def double_bit_error_on_live_path(dut):
    bench = TreeBench(dut, 43)
    await bench.reset()
    rng = bench.rng
    key = ref.ipv4_key(rng, src_port=443, dst_port=0, protocol=6)

    # a path through both cuts and all six splits to a full leaf
    param0 = {"src_shift": 0, "src_bits": 4, "dst_shift": 8, "dst_bits": 3}
    param1 = {"src_shift": 100, "src_bits": 9, "dst_shift": 0, "dst_bits": 0}
    address0 = rng.randrange(bench.depths[0])
    address1 = rng.randrange(bench.depths[1])
    row0 = (address0 + ref.cut_index(param0, key)) % bench.depths[0]
    row1 = (address1 + ref.cut_index(param1, key)) % bench.depths[1]
    split_rows = [rng.randrange(bench.depths[LOCAL_SPLIT0]) for _ in range(ref.SPLIT_LEVELS)]
    first_slot = rng.randrange(bench.slots)
    leaf = ref.pointer(ref.LEVEL_LEAF, first_slot, bench.leaf_size)
    bench.bank.write(0, row0, ref.cut_word(ref.pointer(ref.LEVEL_CUT1, address1), param1))
    bench.bank.write(1, row1, ref.cut_word(ref.pointer(ref.LEVEL_SPLIT0, split_rows[0])))
    split_fields = [
        (ref.FIELD_SRC_PORT, [442, 443, 444]),
        (ref.FIELD_DST_PORT, [0, 1, 2]),
        (ref.FIELD_PROTOCOL, [5, 6, 17]),
        (ref.FIELD_SRC_ADDR, [key["src_addr"] - 1, key["src_addr"], ref.ADDR_MAX]),
        (ref.FIELD_DST_ADDR, [0, key["dst_addr"] - 1, key["dst_addr"]]),
        (ref.FIELD_SRC_PORT, [0, 0, 0]),
    ]
    for level, (field, thresholds) in enumerate(split_fields):
        if level + 1 < ref.SPLIT_LEVELS:
            target = ref.pointer(ref.LEVEL_SPLIT0 + level + 1, split_rows[level + 1])
        else:
            target = leaf
        node = {"field": field, "t0": thresholds[0], "t1": thresholds[1], "t2": thresholds[2]}
        children = [ref.pointer(ref.LEVEL_NONE)] * 4
        children[ref.split_child(node, key)] = target
        row = ref.split_node(field, thresholds, children)
        bench.bank.write(LOCAL_SPLIT0 + level, split_rows[level], row)
    for offset in range(bench.leaf_size):
        slot = (first_slot + offset) % bench.slots
        row = ref.leaf_slot(ref.wildcard_rule(10 + offset, 100 + offset), offset)
        bench.bank.write(LOCAL_LEAF0 + slot % bench.leaf_size, slot // bench.leaf_size, row)
    await bench.flush()

    descriptor = {"valid": 1, "param": ref.pack(ref.CUT_PARAM, param0)}
    descriptor["pointer"] = ref.pack(ref.POINTER, ref.pointer(ref.LEVEL_CUT0, address0))
    await bench.step(key, descriptor)
    await bench.flush()
    assert bench.hits == 1

    # one flipped bit is corrected on the way, two end the walk at that node
    outcomes = []
    for positions in ([17], [17, 400]):
        for level in range(ref.SPLIT_LEVELS):
            local = LOCAL_SPLIT0 + level
            memory = bench.bank.memories[local]
            data = memory.row(split_rows[level])[0]
            bench.bank.inject(local, positions)
            bench.bank.write(local, split_rows[level], data)
            await bench.flush()
            hits, failures = bench.hits, bench.failures
            for _ in range(3):
                await bench.step(key, descriptor)
            await bench.flush()
            outcomes.append((bench.hits - hits, bench.failures - failures))
            bench.bank.write(local, split_rows[level], data)
            await bench.flush()
    assert outcomes == [(3, 0)] * ref.SPLIT_LEVELS + [(0, 3)] * ref.SPLIT_LEVELS, outcomes
    assert bench.bank.reports_checked == 3 * 2 * ref.SPLIT_LEVELS
