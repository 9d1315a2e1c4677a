import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import secded_ref

INJ_POSITIONS = 1 << 10


class Request:
    def __init__(self, write, row, words=(), packed=0):
        self.write = write
        self.row = row
        self.words = list(words)
        self.packed = packed


class EccMemBench:
    def __init__(self, dut):
        self.dut = dut
        self.depth = int(dut.DEPTH.value)
        self.data_w = int(dut.DATA_W.value)
        self.words = int(dut.WORDS.value)
        self.code_w = secded_ref.code_width(self.data_w)
        self.row_bits = self.words * self.code_w
        self.word_mask = (1 << self.data_w) - 1
        self.rows = {}
        self.queue = []
        self.key_expect = None
        self.returns = {}
        self.cycle = 0
        self.grants = 0
        self.injected = 0
        self.key_reads = 0
        self.mnt_reads = 0
        self.blocked = 0
        self.staged = False
        self.announced = None
        self.idle_inputs()
        dut.i_rst_n.value = 0
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())

    def idle_inputs(self):
        dut = self.dut
        dut.i_key_re.value = 0
        dut.i_key_re_next.value = 0
        dut.i_key_row.value = 0
        dut.i_mnt_valid.value = 0
        dut.i_mnt_write.value = 0
        dut.i_mnt_row.value = 0
        dut.i_mnt_wdata.value = 0
        dut.i_inj_valid.value = 0
        dut.i_inj_pos0.value = 0
        dut.i_inj_pos1.value = 0
        dut.i_inj_two.value = 0

    async def reset(self, cycles=4):
        await FallingEdge(self.dut.i_clk)
        self.idle_inputs()
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.rows = {}
        self.key_expect = None
        self.returns = {}
        self.staged = False
        self.announced = None

    def expect_row(self, row):
        data, flips = self.rows.get(row, ([0] * self.words, set()))
        expected = []
        for word in range(self.words):
            low = word * self.code_w
            count = sum(1 for p in flips if low <= p < low + self.code_w)
            expected.append((data[word], count))
        return expected

    def check_read(self, expected, rdata, corrected, uncorrectable, port):
        for word, (data, flips) in enumerate(expected):
            flags = ((corrected >> word) & 1, (uncorrectable >> word) & 1)
            want = {0: (0, 0), 1: (1, 0), 2: (0, 1)}[flips]
            assert flags == want, f"{port} cycle {self.cycle} word {word}: flags {flags}"
            if flips < 2:
                got = (rdata >> (word * self.data_w)) & self.word_mask
                assert got == data, f"{port} cycle {self.cycle} word {word}: data"

    async def step(self, key_row=None, inj=None):
        """Announces a key read of key_row for the next cycle and drives the
        one announced by the previous call."""
        dut = self.dut
        key_row, self.announced = self.announced, key_row
        await FallingEdge(dut.i_clk)
        self.cycle += 1

        if self.key_expect is not None:
            self.check_read(
                self.key_expect,
                int(dut.o_key_rdata.value),
                int(dut.o_key_corrected.value),
                int(dut.o_key_uncorrectable.value),
                "key",
            )
            self.key_expect = None
        returned = self.returns.pop(self.cycle, None)
        assert int(dut.o_mnt_rvalid.value) == int(returned is not None), (
            f"cycle {self.cycle}: rvalid"
        )
        if returned is not None:
            self.check_read(
                returned,
                int(dut.o_mnt_rdata.value),
                int(dut.o_mnt_rcorrected.value),
                int(dut.o_mnt_runcorrectable.value),
                "maintenance",
            )

        init_done = int(dut.o_init_done.value)
        dut.i_key_re.value = int(key_row is not None)
        dut.i_key_row.value = key_row if key_row is not None else 0
        dut.i_key_re_next.value = int(self.announced is not None)
        head = self.queue[0] if self.queue else None
        dut.i_mnt_valid.value = int(head is not None)
        if head is not None:
            dut.i_mnt_write.value = int(head.write)
            dut.i_mnt_row.value = head.row
            dut.i_mnt_wdata.value = head.packed
        dut.i_inj_valid.value = int(inj is not None)
        if inj is not None:
            dut.i_inj_pos0.value = inj[0]
            dut.i_inj_pos1.value = inj[1]
            dut.i_inj_two.value = int(inj[2])

        await ReadOnly()
        # a request is granted from the stage, never in the first cycle it is shown
        ready = int(dut.o_mnt_ready.value)
        assert ready == int(init_done and key_row is None and self.staged), (
            f"cycle {self.cycle}: ready"
        )
        grant = head is not None and ready
        self.staged = head is not None and not grant
        taken = grant and head.write and inj is not None
        assert int(dut.o_inj_taken.value) == int(taken), f"cycle {self.cycle}: inj_taken"

        if key_row is not None:
            self.key_expect = self.expect_row(key_row)
            self.key_reads += 1
        if head is not None and not grant:
            self.blocked += 1
        if grant:
            self.queue.pop(0)
            self.grants += 1
            if head.write:
                flips = set()
                if taken:
                    flips = {inj[0]} | ({inj[1]} if inj[2] else set())
                    flips = {p for p in flips if p < self.row_bits}
                    self.injected += 1
                self.rows[head.row] = (list(head.words), flips)
            else:
                self.returns[self.cycle + 2] = self.expect_row(head.row)
                self.mnt_reads += 1
        return grant, taken

    def write(self, row, words):
        packed = sum(w << (i * self.data_w) for i, w in enumerate(words))
        self.queue.append(Request(True, row, words, packed))

    def read(self, row):
        self.queue.append(Request(False, row))

    def random_words(self, rng):
        return [rng.getrandbits(self.data_w) for _ in range(self.words)]

    async def drain(self, limit=1000):
        for _ in range(limit):
            if not self.queue and not self.returns:
                return
            await self.step()
        raise AssertionError("maintenance queue did not drain")

    async def wait_init(self):
        cycles = 0
        while not int(self.dut.o_init_done.value):
            await self.step()
            cycles += 1
            assert cycles <= self.depth + 2, "init sweep too long"
        return cycles


@cocotb.test()
async def init_sweep_and_reset(dut):
    bench = EccMemBench(dut)
    rng = random.Random(11)
    await bench.reset()

    # a request made during the sweep waits for it
    bench.write(3, bench.random_words(rng))
    cycles = await bench.wait_init()
    assert cycles == bench.depth, f"sweep took {cycles} cycles"
    assert bench.blocked == bench.depth - 1
    await bench.drain()

    for row in range(bench.depth):
        bench.read(row)
    # one grant in two cycles from the stage
    await bench.drain(2 * bench.depth + 10)
    for row in range(bench.depth):
        await bench.step(key_row=row)
    await bench.step()

    # reset under traffic sweeps the memory again
    for row in rng.sample(range(bench.depth), 16):
        bench.write(row, bench.random_words(rng))
    for _ in range(8):
        await bench.step()
    bench.queue.clear()
    await bench.reset(cycles=2)
    assert not int(dut.o_init_done.value)
    await bench.wait_init()
    for row in range(bench.depth):
        await bench.step(key_row=row)
    await bench.step()


@cocotb.test()
async def injection(dut):
    bench = EccMemBench(dut)
    rng = random.Random(12)
    await bench.reset()
    await bench.wait_init()
    code_w = bench.code_w
    row_bits = bench.row_bits
    cases = [
        (0, 0, False),
        (code_w - 1, 0, False),
        (row_bits - 1, 0, False),
        (0, 1, True),
        (code_w - 2, code_w - 1, True),
        (5, 5, True),
        (row_bits, 0, False),
        (INJ_POSITIONS - 1, INJ_POSITIONS - 2, True),
        (rng.randrange(row_bits), rng.randrange(row_bits), True),
    ]
    if bench.words > 1:
        cases += [(0, code_w, True), (code_w + 3, row_bits - 1, True)]
    for inj in cases:
        row = rng.randrange(bench.depth)
        bench.read(row)
        bench.write(row, bench.random_words(rng))
        taken = False
        for _ in range(6):
            _, took = await bench.step(inj=inj)
            taken |= took
            if not bench.queue:
                break
        assert taken, f"injection {inj} not taken"
        assert not bench.queue
        await bench.step()
        bench.read(row)
        await bench.step(key_row=row)
        await bench.drain()
        bench.write(row, bench.random_words(rng))
        bench.read(row)
        await bench.drain()
    assert bench.injected == len(cases)


@cocotb.test()
async def key_reads_race_maintenance(dut):
    bench = EccMemBench(dut)
    rng = random.Random(13)
    await bench.reset()
    await bench.wait_init()
    hot = rng.sample(range(bench.depth), min(bench.depth, 24))
    inj = None
    busy = 0
    for cycle in range(6000):
        while len(bench.queue) < 4:
            row = rng.choice(hot)
            if rng.random() < 0.55:
                bench.write(row, bench.random_words(rng))
            else:
                bench.read(row)
        if inj is None and rng.random() < 0.05:
            inj = (rng.randrange(bench.row_bits + 8), rng.randrange(bench.row_bits), rng.random() < 0.5)

        # one free slot in eight, with stretches of back-to-back key reads
        if busy:
            busy -= 1
            key = True
        elif rng.random() < 0.01:
            busy = rng.randrange(10, 40)
            key = True
        else:
            key = (cycle % 8 != 7) and rng.random() < 0.8
        _, taken = await bench.step(key_row=rng.choice(hot) if key else None, inj=inj)
        if taken:
            inj = None
    await bench.step()
    await bench.drain()
    assert bench.key_reads > 3000
    assert bench.mnt_reads > 200
    assert bench.injected > 50
    assert bench.blocked > 500
