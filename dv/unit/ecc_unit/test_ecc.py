import random
from collections import defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import ecc_model as em

ROW_BITS = 16
DATA_BITS = 512
WORD_LANE = em.ACTION_WORDS


def lane(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class EccBench:
    """Memories, key reads and image writes around the ECC unit, one cycle per step."""

    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED * 104729 + salt)
        self.map = em.MemoryMap(
            int(dut.TREES.value), int(dut.LEAF_SIZE.value), int(dut.RULES.value)
        )
        self.memories = {
            mem_id: em.Memory(mem_id, self.map.specs[mem_id], self.rng) for mem_id in self.map.ids
        }
        self.cycle = 0
        # traffic
        self.key_rate = 0.0
        self.error_bias = 0.5
        self.image_rate = 0.0
        self.race = False
        self.scrub_enable = 0
        self.scrub_interval = 1
        self.clear_state()
        for name in (
            "rst_n mem_ready img_busy img_row ret_valid ret_corrected ret_uncorrectable ret_data "
            "key_valid key_uncorrectable key_row scrub_enable scrub_interval inject inject_arm "
            "inject_mem_id inject_two inject_pos0 inject_pos1 ue_pop"
        ).split():
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())

    def clear_state(self):
        self.log = em.LogModel()
        self.returns = defaultdict(dict)
        self.key_reports = defaultdict(dict)
        self.images = {mem_id: deque() for mem_id in self.map.ids}
        self.image_active = {}
        self.waiting = 0
        self.armed = None
        self.inject_command = None
        self.last_injection = None
        self.popping = False
        self.driven = {}
        self.scrub_reads = defaultdict(list)
        self.read_grants = defaultdict(dict)
        self.counts = defaultdict(int)
        self.last_report_cycle = 0

    def fail(self, message):
        raise AssertionError(f"cycle {self.cycle}: {message}")

    # reset
    async def reset(self, cycles=3, inject=None):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("ret_valid", "key_valid", "img_busy", "inject", "ue_pop"):
            getattr(dut, name).value = 0
        dut.mem_ready.value = (1 << em.LANES) - 1
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
        self.clear_state()
        dut.rst_n.value = 1
        dut.scrub_enable.value = self.scrub_enable
        dut.scrub_interval.value = self.scrub_interval
        if inject is not None:
            self.inject(*inject)
            self.drive_inject()

    # commands
    def inject(self, mem_id, two, pos0, pos1, arm=True):
        self.inject_command = (arm, mem_id, two, pos0, pos1)

    def plant(self, count, kind, mem_ids=None):
        planted = []
        for _ in range(count):
            mem_id = self.rng.choice(mem_ids or self.map.ids)
            memory = self.memories[mem_id]
            row = self.rng.randrange(memory.depth)
            word = self.rng.randrange(memory.words)
            memory.plant(row, word, kind)
            planted.append((mem_id, row))
        return planted

    def queue_image(self, mem_id, row=None):
        memory = self.memories[mem_id]
        if row is None:
            row = self.rng.randrange(memory.depth)
        self.images[mem_id].append((row, self.rng.getrandbits(memory.data_bits)))

    # one cycle
    async def step(self):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle

        valid = int(dut.scrub_valid.value)
        write = int(dut.scrub_write.value) if valid else 0
        rows = int(dut.scrub_row.value) if valid else 0
        self.check_injection()
        self.count_pulses()

        # key reads and image rows hold the memories this cycle
        ready = 0
        image_mask = 0
        image_rows = 0
        for mem_id in self.map.ids:
            memory = self.memories[mem_id]
            if rng.random() < self.key_rate:
                errors = memory.error_rows()
                if errors and rng.random() < self.error_bias:
                    row = rng.choice(errors)
                else:
                    row = rng.randrange(memory.depth)
                state = memory.key_read(row, rng.randrange(memory.words))
                if state != em.NONE:
                    self.key_reports[cycle + 2][mem_id] = (state == em.DOUBLE, row)
                if state == em.SINGLE and memory.has_error(row, em.DOUBLE):
                    self.counts["mixed_rows_corrected"] += 1
            else:
                ready |= 1 << mem_id
            if mem_id not in self.image_active:
                if not self.images[mem_id] and rng.random() < self.image_rate:
                    self.queue_image(mem_id)
                # an image row takes a port only while no scrub request waits on it
                if self.images[mem_id] and not (self.waiting >> mem_id) & 1:
                    self.image_active[mem_id] = self.images[mem_id].popleft()
            if mem_id in self.image_active:
                image_mask |= 1 << mem_id
                image_rows |= self.image_active[mem_id][0] << (mem_id * ROW_BITS)

        # grants
        waiting = 0
        write_data = None
        taken = False
        for mem_id in self.map.ids:
            memory = self.memories[mem_id]
            bit = 1 << mem_id
            injection = None
            if self.armed is not None and self.armed[0] == mem_id:
                injection = self.armed[1:]
            if image_mask & bit:
                if ready & bit:
                    row, data = self.image_active.pop(mem_id)
                    self.note_image(mem_id, row)
                    memory.write(row, data, injection)
                    if injection is not None:
                        taken = True
                        self.last_injection = (mem_id, row)
                    self.counts["image_writes"] += 1
                if valid & bit:
                    waiting |= bit
                continue
            if not valid & bit:
                continue
            row = lane(rows, mem_id, ROW_BITS)
            if row >= memory.depth:
                self.fail(f"scrub request past the depth of memory {mem_id:#x}: row {row}")
            if not ready & bit:
                waiting |= bit
                continue
            if (write >> mem_id) & 1:
                if write_data is None:
                    write_data = int(dut.scrub_data.value)
                self.check_rewrite(mem_id, row, lane(write_data, mem_id, DATA_BITS))
                memory.write(row, memory.data.get(row, 0), injection)
                if injection is not None:
                    taken = True
                    self.last_injection = (mem_id, row)
                self.counts["rewrites"] += 1
            else:
                data, corrected, uncorrectable = memory.read(row)
                self.returns[cycle + 2][mem_id] = (row, data, corrected, uncorrectable)
                self.scrub_reads[mem_id].append((cycle, row))
                self.read_grants[mem_id][row] = cycle
                if (
                    self.race
                    and memory.has_error(row)
                    and not self.images[mem_id]
                    and rng.random() < 0.5
                ):
                    self.queue_image(mem_id, row)
        self.waiting = waiting
        if taken:
            self.armed = None
        self.drive_inject()
        self.drive_pop()

        self.drive("mem_ready", ready)
        self.drive("img_busy", image_mask)
        self.drive("img_row", image_rows)
        self.drive("scrub_enable", self.scrub_enable)
        self.drive("scrub_interval", self.scrub_interval)

        # read returns and key reports due now
        reports = []
        returned = self.returns.pop(cycle, {})
        ret_valid = corrected_bits = uncorrectable_bits = 0
        data_bits = 0
        for mem_id, (row, data, corrected, uncorrectable) in returned.items():
            ret_valid |= 1 << mem_id
            corrected_bits |= corrected << (mem_id * WORD_LANE)
            uncorrectable_bits |= uncorrectable << (mem_id * WORD_LANE)
            data_bits |= data << (mem_id * DATA_BITS)
            if corrected or uncorrectable:
                reports.append(em.Report(mem_id, bool(uncorrectable), row, True))
        self.drive("ret_valid", ret_valid)
        if ret_valid:
            self.drive("ret_corrected", corrected_bits)
            self.drive("ret_uncorrectable", uncorrectable_bits)
        # data matters only where a corrected word may be written back
        if corrected_bits:
            self.drive("ret_data", data_bits)

        key_valid = key_uncorrectable = key_rows = 0
        for mem_id, (uncorrectable, row) in self.key_reports.pop(cycle, {}).items():
            key_valid |= 1 << mem_id
            key_uncorrectable |= int(uncorrectable) << mem_id
            key_rows |= row << (mem_id * ROW_BITS)
            reports.append(em.Report(mem_id, uncorrectable, row, False))
        self.drive("key_valid", key_valid)
        self.drive("key_uncorrectable", key_uncorrectable)
        self.drive("key_row", key_rows)

        if reports:
            self.last_report_cycle = cycle
        self.log.cycle(reports)

    def drive(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def drive_inject(self):
        dut = self.dut
        if self.inject_command is None:
            dut.inject.value = 0
            return
        arm, mem_id, two, pos0, pos1 = self.inject_command
        self.inject_command = None
        dut.inject.value = 1
        dut.inject_arm.value = int(arm)
        dut.inject_mem_id.value = mem_id
        dut.inject_two.value = int(two)
        dut.inject_pos0.value = pos0
        dut.inject_pos1.value = pos1
        self.armed = (mem_id, two, pos0, pos1) if arm else None

    def drive_pop(self):
        """While draining, pop one entry a cycle and compare it with the model."""
        dut = self.dut
        dut.ue_pop.value = 0
        if not self.popping:
            return
        head = None
        if int(dut.ue_head_valid.value):
            head = (
                int(dut.ue_head_scrub.value),
                int(dut.ue_head_mem_id.value),
                int(dut.ue_head_row.value),
            )
        expected = self.log.pop()
        if head != expected:
            self.fail(f"log entry {head}, expected {expected}")
        if head is None:
            self.popping = False
        else:
            dut.ue_pop.value = 1
            self.counts["popped"] += 1

    def note_image(self, mem_id, row):
        read = self.read_grants[mem_id].get(row)
        if read is not None and self.cycle - read <= 6 and self.memories[mem_id].has_error(row):
            self.counts["races"] += 1

    def check_rewrite(self, mem_id, row, data):
        memory = self.memories[mem_id]
        if memory.has_error(row, em.DOUBLE):
            self.fail(f"rewrite of memory {mem_id:#x} row {row} over an uncorrectable word")
        expected = memory.data.get(row, 0)
        got = data & ((1 << memory.data_bits) - 1)
        if got != expected:
            self.fail(
                f"rewrite of memory {mem_id:#x} row {row} carries {got:#x}, the row holds {expected:#x}"
            )
        if data >> memory.data_bits:
            self.fail(f"rewrite of memory {mem_id:#x} sets bits above its data")

    def check_injection(self):
        dut = self.dut
        armed = int(dut.inject_armed.value)
        lanes = int(dut.inj_valid.value) if armed or self.armed is not None else 0
        if armed != int(self.armed is not None):
            self.fail(f"injection armed {armed}, expected {int(self.armed is not None)}")
        expected = 0
        if self.armed is not None and self.armed[0] < em.LANES:
            expected = 1 << self.armed[0]
            two, pos0, pos1 = self.armed[1:]
            got = (int(dut.inj_two.value), int(dut.inj_pos0.value), int(dut.inj_pos1.value))
            if got != (int(two), pos0, pos1):
                self.fail(f"injection fields {got}, expected {(int(two), pos0, pos1)}")
        if lanes != expected:
            self.fail(f"injection offered to lanes {lanes:#x}, expected {expected:#x}")

    def count_pulses(self):
        dut = self.dut
        self.counts["dut_corrected"] += int(dut.corrected.value)
        self.counts["dut_uncorrectable"] += int(dut.uncorrectable.value)
        self.counts["dut_overflow"] += int(dut.log_overflow.value)
        self.counts["dut_lost_pulses"] += int(dut.lost_report.value)
        self.counts["dut_lost"] += int(dut.lost_count.value)
        if int(dut.lost_count.value) and not int(dut.lost_report.value):
            self.fail("lost reports counted without the pulse")

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def quiesce(self, cycles=40, gap=10):
        """Stop key reads, image rows and the scrubber, then wait for a spell without reports."""
        saved = (self.scrub_enable, self.key_rate, self.image_rate)
        self.scrub_enable = 0
        self.key_rate = self.image_rate = 0.0
        while any(self.images.values()) or self.image_active:
            await self.step()
        await self.run(cycles)
        for _ in range(1000):
            if self.cycle - self.last_report_cycle >= gap:
                break
            await self.step()
        else:
            self.fail("reports never stopped")
        self.scrub_enable, self.key_rate, self.image_rate = saved

    # checks at a quiet point
    def check_counters(self):
        dut = self.dut
        log = self.log
        counts = self.counts
        pairs = [
            ("corrected pulses", counts["dut_corrected"], log.corrected),
            ("uncorrectable pulses", counts["dut_uncorrectable"], log.uncorrectable_pulses),
            ("overflow pulses", counts["dut_overflow"], log.overflow_pulses),
            ("lost report pulses", counts["dut_lost_pulses"], log.lost_pulses),
            ("lost reports", counts["dut_lost"], log.lost),
            ("log entries", int(dut.ue_count.value), len(log.log)),
            ("entries lost to a full log", int(dut.ue_lost.value), log.ue_lost),
        ]
        for name, got, expected in pairs:
            if got != expected:
                self.fail(f"{name}: {got}, expected {expected}")
        last = None
        if int(dut.corr_last_valid.value):
            last = (int(dut.corr_last_mem_id.value), int(dut.corr_last_row.value))
        if last != log.corr_last:
            self.fail(f"last corrected {last}, expected {log.corr_last}")

    async def drain_log(self):
        """Pop every entry with the traffic and the scrubber stopped."""
        saved = (self.scrub_enable, self.key_rate, self.image_rate)
        await self.quiesce()
        self.scrub_enable = 0
        self.key_rate = self.image_rate = 0.0
        self.popping = True
        while self.popping:
            await self.step()
        await self.step()
        if int(self.dut.ue_count.value) != 0:
            self.fail("log not empty after draining")
        self.scrub_enable, self.key_rate, self.image_rate = saved


async def start(dut, salt):
    bench = EccBench(dut, salt)
    await bench.reset()
    return bench


def expected_row(bench, mem_id, round_index):
    return (round_index % bench.map.deepest) % bench.map.depth(mem_id)


def check_walk(bench, first_round=0):
    """Every scrub read is the next row of the shared counter, in every memory."""
    counts = []
    for mem_id in bench.map.ids:
        reads = bench.scrub_reads[mem_id]
        for index, (cycle, row) in enumerate(reads):
            want = expected_row(bench, mem_id, first_round + index)
            if row != want:
                bench.fail(f"memory {mem_id:#x} read {index} at cycle {cycle} took row {row}, not {want}")
        counts.append(len(reads))
    if max(counts) - min(counts) > 1:
        bench.fail(f"memories fell apart: {min(counts)} to {max(counts)} reads")
    return min(counts)


@cocotb.test()
async def scrub_walk_idle(dut):
    """With the memories free, each interval reads one row of every memory."""
    bench = await start(dut, 1)
    for interval in (1, 2, 5):
        await bench.reset()
        bench.scrub_interval = interval
        bench.scrub_enable = 1
        await bench.run(interval * 40 + 10)
        bench.scrub_enable = 0
        await bench.run(interval + 6)
        rounds = check_walk(bench)
        for mem_id in bench.map.ids:
            cycles = [cycle for cycle, _ in bench.scrub_reads[mem_id]]
            gaps = {b - a for a, b in zip(cycles, cycles[1:])}
            if gaps != {interval}:
                bench.fail(f"interval {interval}: reads of memory {mem_id:#x} {sorted(gaps)} apart")
        assert rounds >= 40
    # the row of an interval of zero reads as one
    await bench.reset()
    bench.scrub_interval = 0
    bench.scrub_enable = 1
    await bench.run(30)
    bench.scrub_enable = 0
    await bench.run(6)
    cycles = [cycle for cycle, _ in bench.scrub_reads[bench.map.ids[0]]]
    assert {b - a for a, b in zip(cycles, cycles[1:])} == {1}


@cocotb.test()
async def scrub_passes_under_load(dut):
    """Busy memories and image rows slow the walk but skip no row, and passes count."""
    bench = await start(dut, 2)
    deepest = bench.map.deepest
    interval = 3
    bench.key_rate = 0.7
    bench.image_rate = 0.02
    bench.scrub_interval = interval
    bench.scrub_enable = 1
    cycles = 0
    while min(len(bench.scrub_reads[mem_id]) for mem_id in bench.map.ids) < deepest + 40:
        await bench.step()
        cycles += 1
        assert cycles < 40 * deepest, "the walk stalled"
    bench.scrub_enable = 0
    await bench.quiesce()
    rounds = check_walk(bench)
    passes = int(dut.scrub_passes.value)
    if passes != rounds // deepest:
        bench.fail(f"{passes} passes after {rounds} rounds of {deepest} rows")
    # a round starts no sooner than one interval after the one before
    for mem_id in bench.map.ids:
        reads = [cycle for cycle, _ in bench.scrub_reads[mem_id]]
        for span in range(2, 9):
            for first in range(len(reads) - span):
                if reads[first + span] - reads[first] < (span - 1) * interval + 1:
                    bench.fail(f"memory {mem_id:#x}: {span + 1} reads within "
                               f"{reads[first + span] - reads[first] + 1} cycles")
    assert bench.counts["image_writes"] > 20
    bench.check_counters()


@cocotb.test()
async def corrected_errors_repaired(dut):
    """Single-bit errors found by key reads and the scrubber are counted and rewritten."""
    bench = await start(dut, 3)
    bench.plant(60, em.SINGLE)
    bench.key_rate = 0.4
    bench.error_bias = 0.7
    bench.image_rate = 0.01
    bench.scrub_interval = 3
    bench.scrub_enable = 1
    await bench.run(3000)
    await bench.quiesce()
    bench.check_counters()
    assert bench.counts["rewrites"] > 10 and bench.log.corrected > 10
    # a quiet walk finds and repairs whatever the key reads missed
    bench.key_rate = 0.0
    bench.image_rate = 0.0
    bench.scrub_interval = 1
    for _ in range(3):
        await bench.run(2 * bench.map.deepest + 50)
        await bench.quiesce()
    left = {
        mem_id: memory.error_rows(em.SINGLE)
        for mem_id, memory in bench.memories.items()
        if memory.error_rows(em.SINGLE)
    }
    if left:
        bench.fail(f"single-bit errors left after three passes: {left}")
    bench.check_counters()
    assert bench.log.uncorrectable_pulses == 0


@cocotb.test()
async def uncorrectable_errors_logged(dut):
    """Double-bit errors fill the log in arbitration order, then overflow, never rewritten."""
    bench = await start(dut, 4)
    bench.plant(30, em.DOUBLE)
    bench.plant(30, em.SINGLE)
    # action rows whose corrected word must not carry the broken one back
    action = bench.memories[em.ACTION_ID]
    for _ in range(12):
        row = bench.rng.randrange(action.depth)
        words = bench.rng.sample(range(action.words), 2)
        action.plant(row, words[0], em.SINGLE)
        action.plant(row, words[1], em.DOUBLE)
    bench.key_rate = 0.5
    bench.error_bias = 0.8
    bench.scrub_interval = 2
    bench.scrub_enable = 1
    for _ in range(4):
        await bench.run(800)
        await bench.quiesce()
        bench.check_counters()
        await bench.drain_log()
    bench.scrub_enable = 0
    await bench.quiesce()
    assert bench.log.overflow_pulses > 0 and bench.log.ue_lost > 0
    assert bench.log.lost > 0, "no cycle had more reports than the log takes"
    assert bench.counts["mixed_rows_corrected"] > 5
    assert bench.counts["popped"] >= em.LOG_DEPTH
    # double-bit errors stay until an image row replaces them
    doubles = sum(len(memory.error_rows(em.DOUBLE)) for memory in bench.memories.values())
    assert doubles > 0
    bench.check_counters()


@cocotb.test()
async def rewrite_dropped_after_image_row(dut):
    """An image row that lands after the read wins over the corrected rewrite."""
    bench = await start(dut, 5)
    targets = bench.map.ids[:3] + [em.ACTION_ID]
    bench.race = True
    bench.scrub_interval = 1
    bench.scrub_enable = 1
    bench.key_rate = 0.3
    bench.error_bias = 0.9
    for _ in range(12):
        bench.plant(12, em.SINGLE, targets)
        await bench.run(400)
    await bench.quiesce()
    bench.check_counters()
    assert bench.counts["races"] > 20, f"only {bench.counts['races']} races"
    assert bench.counts["rewrites"] > 5


def absent_ids(bench):
    ids = [0x41, 0x7F]
    if bench.map.trees < em.MAX_TREES:
        ids.append(bench.map.trees * em.TREE_MEMS)
    if bench.map.leaf_size < 8:
        ids.append(em.LOCAL_LEAF0 + bench.map.leaf_size)
    return ids


@cocotb.test()
async def injection_control(dut):
    """Injection waits at its memory for the next write, image row or rewrite."""
    bench = await start(dut, 6)
    rng = bench.rng
    bench.scrub_interval = 1
    bench.scrub_enable = 1
    bench.key_rate = 0.3
    outcomes = {em.NONE: 0, em.SINGLE: 0, em.DOUBLE: 0}
    for _ in range(80):
        mem_id = rng.choice(bench.map.ids)
        memory = bench.memories[mem_id]
        stored = memory.stored_bits * memory.words
        choice = rng.random()
        two = choice < 0.7
        pos0 = rng.randrange(stored) if choice > 0.05 else rng.randrange(stored, 1 << 10)
        if choice < 0.15:
            pos1 = rng.randrange(stored, 1 << 10)
        elif choice < 0.25:
            pos1 = pos0
        elif choice < 0.45 and memory.words == 1:
            pos1 = rng.randrange(stored)
        else:
            word = pos0 // memory.stored_bits if pos0 < stored else 0
            pos1 = word * memory.stored_bits + rng.randrange(memory.stored_bits)
        # an ID with no memory stays armed until disarmed or replaced
        if rng.random() < 0.2:
            bench.inject(rng.choice(absent_ids(bench)), 1, 0, 1)
            await bench.run(5)
            assert bench.armed is not None
            bench.inject(0, 0, 0, 0, arm=False)
            await bench.run(2)
            assert bench.armed is None
        bench.inject(mem_id, two, pos0, pos1)
        await bench.step()
        bench.queue_image(mem_id)
        for _ in range(300):
            await bench.step()
            if bench.armed is None:
                break
        assert bench.armed is None, "injection never taken"
        taken_id, taken_row = bench.last_injection
        target = bench.memories[taken_id]
        outcomes[max(target.row_errors(taken_row))] += 1
    await bench.quiesce()
    bench.check_counters()
    assert all(outcomes.values()), f"injections by outcome: {outcomes}"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with errors, repairs, log entries and an armed injection in flight."""
    bench = await start(dut, 7)
    rng = bench.rng
    for _ in range(3):
        bench.plant(20, em.SINGLE)
        bench.plant(10, em.DOUBLE)
        bench.key_rate = 0.5
        bench.image_rate = 0.02
        bench.scrub_interval = rng.randrange(1, 4)
        bench.scrub_enable = 1
        bench.inject(rng.choice(bench.map.ids), 1, 0, 1)
        await bench.run(rng.randrange(100, 400))
        dut = bench.dut
        # every output at its reset value, with an injection and the scrubber
        # started in the first cycle after it
        await bench.reset(rng.randrange(1, 4), inject=(bench.map.ids[-1], 0, 3, 3))
        assert int(dut.scrub_valid.value) == 0 and int(dut.inj_valid.value) == 0
        assert int(dut.ue_count.value) == 0 and not int(dut.corr_last_valid.value)
        assert int(dut.scrub_passes.value) == 0 and not int(dut.inject_armed.value)
        assert int(dut.corrected.value) == 0 and int(dut.uncorrectable.value) == 0
        await bench.step()
        assert int(dut.inject_armed.value) and int(dut.scrub_valid.value)
        await bench.run(300)
        await bench.quiesce()
        bench.check_counters()
        await bench.drain_log()
