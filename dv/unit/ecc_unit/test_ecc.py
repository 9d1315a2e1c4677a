import random
from collections import defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import ecc_model as em

ROW_BITS = 16
# head register, then two registers on the way to the slot, which takes the command at the end
# of that cycle; slot events reach the unit two cycles later
SLOT_ENTRY_DELAY = 4
STATUS_DELAY = 2
CORRECTED, UNCORRECTABLE, FREED, LANDED = 1, 2, 4, 8
# memory positions of one lane on the report and status ports
MEMS = em.LANES
# a round that waits for its predecessor starts in the cycle the last read of that one is
# handed over, and offers its first read two cycles later
ROUND_TURNAROUND = 2


class Slot:
    """Scrub entries of one memory's copies as their slots serve them. Each copy reads and
    frees in its own cycles; the status return joins them."""

    __slots__ = ("row", "phase", "earliest", "read_cycle", "write_after", "outcome", "freed")

    def __init__(self, row, earliest, lanes):
        self.row = row
        self.phase = ["read"] * lanes
        self.earliest = earliest
        self.read_cycle = [None] * lanes
        self.write_after = [None] * lanes
        # per copy: (status cycle, corrected, uncorrectable) of its read, and its free cycle
        self.outcome = [None] * lanes
        self.freed = [None] * lanes


class EccBench:
    """The head, the memory slots and the key reads around the ECC unit, one cycle per step."""

    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED * 104729 + salt)
        self.map = em.MemoryMap(
            int(dut.TREES.value), int(dut.LEAF_SIZE.value), int(dut.RULES.value)
        )
        self.lanes = int(dut.LANES.value)
        self.banks = self.lanes * self.lanes
        self.meter_ids = [em.METER_ID + bank for bank in range(self.banks)]
        # every lane holds a copy of every memory; lane 0's copies stand for the memory
        self.copies = [
            {mem_id: em.Memory(mem_id, self.map.specs[mem_id], self.rng) for mem_id in self.map.ids}
            for _ in range(self.lanes)
        ]
        self.memories = self.copies[0]
        self.cycle = 0
        # traffic
        self.key_rate = 0.0
        self.error_bias = 0.5
        self.image_rate = 0.0
        self.send_rate = 0.7
        self.ready_rate = 1.0
        self.slot_rate = 1.0
        self.writeback_delay = 0
        self.race = False
        self.scrub_enable = 0
        self.scrub_interval = 1
        # meter bank reports and the meter's taking of an armed injection
        self.meter_rate = 0.0
        self.meter_uncorrectable_rate = 0.3
        self.meter_take_rate = 0.0
        self.clear_state()
        for name in (
            "rst_n key_valid key_uncorrectable key_row status_landed status_corrected "
            "status_uncorrectable status_freed scrub_ready inj_taken scrub_enable scrub_interval "
            "inject inject_arm inject_mem_id inject_lane inject_two inject_pos0 inject_pos1 ue_pop "
            "meter_valid meter_uncorrectable meter_sweep meter_row meter_inj_taken"
        ).split():
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())

    def clear_state(self):
        self.log = em.LogModel()
        self.scrub = em.ScrubModel(self.map)
        self.counts = defaultdict(int)
        self.key_reports = defaultdict(dict)
        self.directed = defaultdict(list)
        self.meter_directed = defaultdict(list)
        # joined status per cycle and memory: landed, corrected and uncorrectable lane masks, freed
        self.statuses = defaultdict(lambda: defaultdict(lambda: [0, 0, 0, 0]))
        self.deferred = defaultdict(list)
        self.slots = {}
        self.images = deque()
        self.landing = defaultdict(list)
        self.written = defaultdict(dict)
        self.armed = None
        self.inject_command = None
        self.inject_on_take = None
        self.last_injection = None
        self.popping = False
        self.driven = {}
        self.prev_ready = False
        self.prev_freed = ()
        self.last_report_cycle = 0

    def fail(self, message):
        raise AssertionError(f"cycle {self.cycle}: {message}")

    # reset
    async def reset(self, cycles=3, inject=None):
        dut = self.dut
        dut.rst_n.value = 0
        for name in (
            "key_valid status_corrected status_uncorrectable status_freed status_landed "
            "scrub_ready inj_taken inject ue_pop meter_valid meter_inj_taken"
        ).split():
            getattr(dut, name).value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
        self.clear_state()
        dut.rst_n.value = 1
        dut.scrub_enable.value = self.scrub_enable
        dut.scrub_interval.value = self.scrub_interval
        self.scrub.note_enable(self.cycle, self.scrub_enable)
        if inject is not None:
            self.inject(*inject)
            self.drive_inject(False)

    # commands
    def inject(self, mem_id, two, pos0, pos1, arm=True, lane=0):
        self.inject_command = (arm, mem_id, two, pos0, pos1, lane)

    def all_memories(self):
        return [memory for copies in self.copies for memory in copies.values()]

    def plant(self, count, kind, mem_ids=None, lane=None):
        planted = []
        for _ in range(count):
            mem_id = self.rng.choice(mem_ids or self.map.ids)
            copy = lane
            if copy is None:
                copy = self.rng.randrange(self.lanes) if self.lanes > 1 else 0
            memory = self.copies[copy][mem_id]
            row = self.rng.randrange(memory.depth)
            word = self.rng.randrange(memory.words)
            memory.plant(row, word, kind)
            planted.append((mem_id, row))
        return planted

    def queue_image(self, mem_id, row=None):
        memory = self.memories[mem_id]
        if row is None:
            row = self.rng.randrange(memory.depth)
        self.images.append((mem_id, row, self.rng.getrandbits(memory.data_bits)))

    def key_report(self, mem_id, row, uncorrectable=False, delay=1, lane=0):
        """A key read report of one lane that reaches the unit `delay` cycles from now."""
        self.directed[self.cycle + delay].append((mem_id, row, uncorrectable, lane))

    def meter_report(self, bank, row, uncorrectable=False, sweep=False, delay=1):
        """A meter bank's report that reaches the unit `delay` cycles from now."""
        self.meter_directed[self.cycle + delay].append((bank, row, uncorrectable, sweep))

    def meter_reports(self, cycle):
        """The meter banks' reports of this cycle, driven on their ports. Bank b has
        memory ID 0x48 + b and is read by lane b mod 2."""
        rng = self.rng
        due = {bank: (row, unc, sweep) for bank, row, unc, sweep in self.meter_directed.pop(cycle, ())}
        for bank in range(self.banks):
            if bank not in due and self.meter_rate and rng.random() < self.meter_rate:
                due[bank] = (
                    rng.getrandbits(em.RULE_ID_BITS) % self.map.rules,
                    rng.random() < self.meter_uncorrectable_rate,
                    rng.random() < 0.5,
                )
        valid = uncorrectable = sweep = rows = 0
        reports = []
        for bank, (row, unc, swept) in due.items():
            valid |= 1 << bank
            uncorrectable |= int(unc) << bank
            sweep |= int(swept) << bank
            rows |= row << (bank * em.RULE_ID_BITS)
            reports.append(em.Report(em.METER_ID + bank, unc, row, swept, bank % 2))
            self.counts["meter_reports"] += 1
        self.drive("meter_valid", valid)
        self.drive("meter_uncorrectable", uncorrectable)
        self.drive("meter_sweep", sweep)
        if valid:
            self.drive("meter_row", rows)
        return reports

    # one cycle
    async def step(self):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle

        offered = None
        if int(dut.scrub_valid.value):
            offered = (int(dut.scrub_mem_id.value), int(dut.scrub_row.value))
            if offered[0] not in self.memories:
                self.fail(f"scrub command for memory {offered[0]:#x}, which the build lacks")
        self.check_injection()
        self.count_pulses()
        error = self.scrub.resolve(cycle - 1, offered, self.prev_ready, self.prev_freed)
        if error:
            self.fail(error)

        # the head: an image row goes ahead of the scrub command
        if self.image_rate and rng.random() < self.image_rate:
            self.queue_image(rng.choice(self.map.ids))
        sent = None
        if self.images and rng.random() < self.send_rate:
            sent = self.images.popleft()
        ready = sent is None and rng.random() < self.ready_rate
        taken = False
        if sent is not None:
            mem_id, row, data = sent
            injection = None
            if self.armed is not None and self.armed[0] == mem_id:
                injection = self.armed[1:]
                taken = True
                self.last_injection = (mem_id, row)
                if self.inject_on_take is not None:
                    self.inject(*self.inject_on_take)
                    self.inject_on_take = None
                    self.counts["injections_replaced"] += 1
            self.landing[cycle + SLOT_ENTRY_DELAY].append((mem_id, row, data, injection))
        if offered is not None and ready:
            mem_id, row = offered
            if mem_id in self.slots:
                self.fail(f"scrub command to memory {mem_id:#x} while its entry is full")
            self.slots[mem_id] = Slot(row, cycle + SLOT_ENTRY_DELAY, self.lanes)
            self.counts["scrub_commands"] += 1

        # image rows land first in every copy, key reads hold their memories
        busy = set()
        for mem_id, row, data, injection in self.landing.pop(cycle, ()):
            for lane, copies in enumerate(self.copies):
                marks = None
                if injection is not None and injection[3] == lane:
                    marks = injection[:3]
                copies[mem_id].write(row, data, marks)
                busy.add((lane, mem_id))
            self.written[mem_id][row] = cycle
            self.statuses[cycle + STATUS_DELAY][mem_id][0] = 1
            self.counts["image_writes"] += 1
        if self.key_rate:
            for lane, copies in enumerate(self.copies):
                for mem_id in self.map.ids:
                    if rng.random() >= self.key_rate:
                        continue
                    busy.add((lane, mem_id))
                    memory = copies[mem_id]
                    errors = memory.error_rows() if memory.errors else ()
                    if errors and rng.random() < self.error_bias:
                        row = rng.choice(errors)
                    else:
                        row = rng.randrange(memory.depth)
                    state = memory.key_read(row, rng.randrange(memory.words))
                    if state != em.NONE:
                        self.key_reports[cycle + 2][(lane, mem_id)] = (state == em.DOUBLE, row)
                    if state == em.SINGLE and memory.has_error(row, em.DOUBLE):
                        self.counts["mixed_rows_corrected"] += 1
        for mem_id in list(self.slots):
            for lane in range(self.lanes):
                if (lane, mem_id) not in busy and mem_id in self.slots:
                    self.serve(mem_id, lane, cycle)

        # status return and key reports due now; a joined outcome of several copies is
        # reported one copy a cycle in lane order
        reports = list(self.deferred.pop(cycle, ()))
        freed = []
        bits = {"status_corrected": 0, "status_uncorrectable": 0, "status_freed": 0}
        landed = 0
        for mem_id, (was_landed, corrected, uncorrectable, was_freed) in self.statuses.pop(cycle, {}).items():
            if was_landed:
                landed |= 1 << mem_id
            for lane in range(self.lanes):
                bits["status_corrected"] |= ((corrected >> lane) & 1) << (lane * MEMS + mem_id)
                bits["status_uncorrectable"] |= ((uncorrectable >> lane) & 1) << (lane * MEMS + mem_id)
            if was_freed:
                bits["status_freed"] |= 1 << mem_id
                freed.append(mem_id)
            order = [lane for lane in range(self.lanes) if ((corrected | uncorrectable) >> lane) & 1]
            row = self.scrub.sent_row.get(mem_id)
            for position, lane in enumerate(order):
                report = em.Report(mem_id, bool((uncorrectable >> lane) & 1), row, True, lane)
                if position == 0:
                    reports.append(report)
                else:
                    self.deferred[cycle + position].append(report)
                    self.counts["scrub_reports_deferred"] += 1
        for name, value in bits.items():
            self.drive(name, value)
        self.drive("status_landed", landed)

        key_valid = key_uncorrectable = key_rows = 0
        due = self.key_reports.pop(cycle, {})
        for mem_id, row, uncorrectable, lane in self.directed.pop(cycle, ()):
            due[(lane, mem_id)] = (uncorrectable, row)
        for (lane, mem_id), (uncorrectable, row) in due.items():
            position = lane * MEMS + mem_id
            key_valid |= 1 << position
            key_uncorrectable |= int(uncorrectable) << position
            key_rows |= row << (position * ROW_BITS)
            reports.append(em.Report(mem_id, uncorrectable, row, False, lane))
        self.drive("key_valid", key_valid)
        self.drive("key_uncorrectable", key_uncorrectable)
        if key_valid:
            self.drive("key_row", key_rows)

        reports += self.meter_reports(cycle)

        if reports:
            self.last_report_cycle = cycle
        winner = self.log.cycle(reports)
        # the meter writes back its own corrected rows, so its reports queue no repair
        if winner is not None and not winner.uncorrectable and not winner.scrub and \
                winner.mem_id < em.METER_ID:
            self.scrub.request(cycle, winner.mem_id, winner.row)

        # a meter write or reset command takes an injection armed for a bank of the build
        meter_taken = bool(
            self.armed is not None and self.armed[0] in self.meter_ids and self.meter_take_rate
            and rng.random() < self.meter_take_rate
        )
        if meter_taken:
            self.counts["meter_injections"] += 1
            self.last_injection = (self.armed[0], None)

        self.drive("scrub_ready", int(ready))
        self.drive("inj_taken", int(taken))
        self.drive("meter_inj_taken", int(meter_taken))
        self.drive_inject(taken or meter_taken)
        self.drive_pop()
        self.drive("scrub_enable", self.scrub_enable)
        self.drive("scrub_interval", self.scrub_interval)
        self.scrub.note_enable(cycle, self.scrub_enable)
        self.prev_ready = ready
        self.prev_freed = tuple(freed)

    def serve(self, mem_id, lane, cycle):
        """Give a free cycle of one copy of a memory to its scrub entry."""
        slot = self.slots[mem_id]
        memory = self.copies[lane][mem_id]
        phase = slot.phase[lane]
        if phase == "done":
            return
        if phase == "read":
            if cycle < slot.earliest or self.rng.random() >= self.slot_rate:
                return
            _, corrected, uncorrectable = memory.read(slot.row)
            outcome = cycle + 1 + STATUS_DELAY
            slot.read_cycle[lane] = cycle
            slot.outcome[lane] = (outcome, bool(corrected and not uncorrectable), bool(uncorrectable))
            if uncorrectable or not corrected:
                slot.phase[lane] = "done"
                slot.freed[lane] = outcome
            else:
                slot.phase[lane] = "write"
                slot.write_after[lane] = cycle + 1 + self.rng.randrange(self.writeback_delay + 1)
            if corrected and self.race and self.rng.random() < 0.5:
                self.queue_image(mem_id, slot.row)
            self.join_outcome(mem_id)
            return
        # an image row written to the row after the read cancels the write-back
        written = self.written[mem_id].get(slot.row)
        if written is not None and written > slot.read_cycle[lane]:
            self.counts["writebacks_dropped"] += 1
            if cycle == slot.read_cycle[lane] + 1:
                self.counts["dropped_with_outcome"] += 1
            self.free_copy(mem_id, lane, cycle + STATUS_DELAY)
            return
        if cycle <= slot.write_after[lane] or self.rng.random() >= self.slot_rate:
            return
        memory.repair(slot.row)
        self.counts["writebacks"] += 1
        self.free_copy(mem_id, lane, cycle + STATUS_DELAY)

    def join_outcome(self, mem_id):
        """Once every copy has read the row, its outcome reaches the unit with each copy's bits."""
        slot = self.slots[mem_id]
        if any(outcome is None for outcome in slot.outcome):
            return
        when = max(outcome[0] for outcome in slot.outcome)
        status = self.statuses[when][mem_id]
        for lane, (_, corrected, uncorrectable) in enumerate(slot.outcome):
            status[1] |= int(corrected) << lane
            status[2] |= int(uncorrectable) << lane
        self.join_freed(mem_id)

    def free_copy(self, mem_id, lane, when):
        slot = self.slots[mem_id]
        slot.phase[lane] = "done"
        slot.freed[lane] = when
        self.join_freed(mem_id)

    def join_freed(self, mem_id):
        """The entry is free for the scrubber once every copy has freed it and read it."""
        slot = self.slots[mem_id]
        if any(when is None for when in slot.freed) or any(o is None for o in slot.outcome):
            return
        self.statuses[max(slot.freed)][mem_id][3] = 1
        del self.slots[mem_id]

    def drive(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def drive_inject(self, taken):
        """Drive this cycle's INJECT command; a command wins over a row that takes the old one."""
        dut = self.dut
        if self.inject_command is None:
            dut.inject.value = 0
            if taken:
                self.armed = None
            return
        arm, mem_id, two, pos0, pos1, lane = self.inject_command
        self.inject_command = None
        dut.inject.value = 1
        dut.inject_arm.value = int(arm)
        dut.inject_mem_id.value = mem_id
        dut.inject_two.value = int(two)
        dut.inject_pos0.value = pos0
        dut.inject_pos1.value = pos1
        dut.inject_lane.value = lane
        # the lane is kept only with copies in more than one lane
        self.armed = (mem_id, two, pos0, pos1, lane if self.lanes > 1 else 0) if arm else None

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
                int(dut.ue_head_lane.value),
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

    def check_injection(self):
        dut = self.dut
        armed = int(dut.inj_armed.value)
        if armed != int(dut.inject_armed.value):
            self.fail("armed state differs between the head and the control port")
        if armed != int(self.armed is not None):
            self.fail(f"injection armed {armed}, expected {int(self.armed is not None)}")
        if self.armed is not None:
            got = (
                int(dut.inj_mem_id.value),
                int(dut.inj_two.value),
                int(dut.inj_pos0.value),
                int(dut.inj_pos1.value),
                int(dut.inj_lane.value),
            )
            mem_id, two, pos0, pos1, lane = self.armed
            if got != (mem_id, int(two), pos0, pos1, lane):
                self.fail(f"injection {got}, expected {(mem_id, int(two), pos0, pos1, lane)}")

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

    async def run_rounds(self, last, stall=2000):
        """Step until round `last` has begun, failing if no round begins for `stall` cycles."""
        seen, since = self.scrub.round, 0
        while self.scrub.round < last:
            await self.step()
            since += 1
            if self.scrub.round != seen:
                seen, since = self.scrub.round, 0
            elif since > stall:
                self.fail(f"no new round for {stall} cycles after round {seen}")

    async def quiesce(self, cycles=40, gap=10):
        """Stop key reads, image rows and the scrubber, then wait until all is settled."""
        saved = (self.scrub_enable, self.key_rate, self.image_rate, self.ready_rate,
                 self.meter_rate)
        self.scrub_enable = 0
        self.key_rate = self.image_rate = self.meter_rate = 0.0
        self.ready_rate = max(self.ready_rate, 0.5)
        for _ in range(20000):
            if not self.images and not self.landing and not self.slots and self.scrub.idle() \
                    and not self.deferred:
                break
            await self.step()
        else:
            self.fail(f"scrubber never settled: queue {self.scrub.queue}, slots {list(self.slots)}")
        await self.run(cycles)
        for _ in range(1000):
            if self.cycle - self.last_report_cycle >= gap:
                break
            await self.step()
        else:
            self.fail("reports never stopped")
        if not self.scrub.idle() or int(self.dut.scrub_valid.value):
            self.fail("scrub command offered after the scrubber settled")
        (self.scrub_enable, self.key_rate, self.image_rate, self.ready_rate,
         self.meter_rate) = saved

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
            ("scrub passes", int(dut.scrub_passes.value), self.scrub.passes()),
        ]
        for name, got, expected in pairs:
            if got != expected:
                self.fail(f"{name}: {got}, expected {expected}")
        last = None
        if int(dut.corr_last_valid.value):
            last = (
                int(dut.corr_last_lane.value),
                int(dut.corr_last_mem_id.value),
                int(dut.corr_last_row.value),
            )
        if last != log.corr_last:
            self.fail(f"last corrected {last}, expected {log.corr_last}")

    async def drain_log(self):
        """Pop every entry with the traffic and the scrubber stopped."""
        saved = (self.scrub_enable, self.key_rate, self.image_rate, self.meter_rate)
        await self.quiesce()
        self.scrub_enable = 0
        self.key_rate = self.image_rate = self.meter_rate = 0.0
        self.popping = True
        while self.popping:
            await self.step()
        await self.step()
        if int(self.dut.ue_count.value) != 0:
            self.fail("log not empty after draining")
        self.scrub_enable, self.key_rate, self.image_rate, self.meter_rate = saved


async def start(dut, salt):
    bench = EccBench(dut, salt)
    await bench.reset()
    return bench


def check_round_timing(bench, interval):
    """With the head always ready and idle memories, rounds follow the interval or each other."""
    scrub = bench.scrub
    rounds = sorted(scrub.first_offer)
    count = len(bench.map.ids)
    checked = 0
    for index in rounds:
        first = scrub.first_offer[index]
        last = scrub.last_handshake.get(index)
        if last is None:
            continue
        if last - first != count - 1:
            bench.fail(f"round {index} took {last - first + 1} cycles for {count} memories")
        if index - 1 in scrub.first_offer and index - 1 in scrub.last_handshake:
            want = max(
                scrub.first_offer[index - 1] + max(interval, 1),
                scrub.last_handshake[index - 1] + ROUND_TURNAROUND,
            )
            if first != want:
                bench.fail(f"interval {interval}: round {index} began at {first}, not {want}")
            checked += 1
    return checked


@cocotb.test()
async def scrub_walk_idle(dut):
    """With idle memories and a ready head, rounds read one row of every memory per interval."""
    bench = await start(dut, 1)
    count = len(bench.map.ids)
    for interval in (1, count // 2, count + 5, 3 * count, 0):
        await bench.reset()
        bench.scrub_interval = interval
        bench.scrub_enable = 1
        await bench.run(max(interval, count + 2) * 12 + 10)
        bench.scrub_enable = 0
        await bench.quiesce()
        checked = check_round_timing(bench, interval)
        assert checked >= 10, f"interval {interval}: only {checked} rounds timed"
        assert bench.scrub.stats["credit_stalls"] == 0
        bench.check_counters()


@cocotb.test()
async def scrub_passes_under_load(dut):
    """A busy head and busy memories slow the rounds but skip no row, and passes count."""
    bench = await start(dut, 2)
    deepest = bench.map.deepest
    bench.key_rate = 0.6
    bench.image_rate = 0.02
    bench.ready_rate = 0.7
    bench.scrub_interval = 3
    bench.scrub_enable = 1
    await bench.run_rounds(deepest + 3)
    bench.scrub_enable = 0
    await bench.quiesce()
    assert int(dut.scrub_passes.value) >= 1
    assert bench.counts["image_writes"] > 20
    bench.check_counters()


@cocotb.test()
async def credits_hold_commands(dut):
    """Slow memories keep their credits out, and commands wait for them."""
    bench = await start(dut, 8)
    bench.slot_rate = 0.08
    bench.ready_rate = 0.9
    bench.scrub_interval = 1
    bench.scrub_enable = 1
    bench.plant(20, em.SINGLE)
    bench.key_rate = 0.2
    bench.error_bias = 0.8
    bench.writeback_delay = 6
    await bench.run(4000)
    await bench.quiesce()
    bench.check_counters()
    stats = bench.scrub.stats
    assert stats["credit_stalls"] > 50, stats
    assert stats["round_reads"] > 10 * len(bench.map.ids), stats


@cocotb.test()
async def corrected_errors_repaired(dut):
    """Single-bit errors found by key reads are repaired, those found by rounds written back."""
    bench = await start(dut, 3)
    bench.plant(60, em.SINGLE)
    bench.key_rate = 0.4
    bench.error_bias = 0.7
    bench.ready_rate = 0.8
    bench.scrub_interval = 3
    bench.scrub_enable = 1
    for _ in range(30):
        bench.queue_image(bench.rng.choice(bench.map.ids))
        await bench.run(100)
    await bench.quiesce()
    bench.check_counters()
    stats = bench.scrub.stats
    assert stats["repairs_sent"] > 10 and bench.log.corrected > 10, stats
    assert bench.counts["writebacks"] > 10
    # a quiet pass finds and writes back whatever the key reads missed
    bench.key_rate = 0.0
    bench.ready_rate = 1.0
    bench.scrub_interval = 1
    bench.scrub_enable = 1
    await bench.run_rounds(bench.scrub.rounds_done() + bench.map.deepest)
    await bench.quiesce()
    left = {
        (memory.mem_id, lane): memory.error_rows(em.SINGLE)
        for lane, copies in enumerate(bench.copies)
        for memory in copies.values()
        if memory.error_rows(em.SINGLE)
    }
    if left:
        bench.fail(f"single-bit errors left after a pass: {left}")
    bench.check_counters()
    assert bench.log.uncorrectable_pulses == 0


@cocotb.test()
async def repair_queue_rules(dut):
    """Repairs come only from taken corrected key reads, four wait, duplicates and extras drop."""
    bench = await start(dut, 9)
    rng = bench.rng
    targets = rng.sample(bench.map.ids, 3)
    for round_index in range(6):
        # hold the head so that the queue fills behind the command register
        bench.ready_rate = 0.0
        rows = []
        for index in range(7):
            mem_id = targets[index % 3]
            row = rng.randrange(bench.map.depth(mem_id))
            bench.memories[mem_id].plant(row, 0, em.SINGLE)
            rows.append((mem_id, row))
            bench.key_report(mem_id, row)
            await bench.step()
        for mem_id, row in (rows[1], rows[0], rows[2]):
            bench.key_report(mem_id, row)
            await bench.step()
        # two reports in one cycle: only the lower memory ID is taken and repaired
        low, high = sorted(rng.sample(bench.map.ids, 2))
        bench.key_report(high, 1)
        bench.key_report(low, 2)
        await bench.run(6)
        bench.ready_rate = 1.0 if round_index % 2 else 0.5
        await bench.quiesce()
        bench.check_counters()
    stats = bench.scrub.stats
    assert stats["repairs_full"] >= 6 and stats["repairs_duplicate"] >= 12, stats
    assert stats["repairs_sent"] == stats["repairs_queued"], stats
    assert bench.log.lost >= 6
    # repairs among round reads and busy memories
    bench.plant(40, em.SINGLE)
    bench.key_rate = 0.5
    bench.error_bias = 0.9
    bench.ready_rate = 0.6
    bench.slot_rate = 0.5
    bench.scrub_interval = 1
    bench.scrub_enable = 1
    await bench.run(3000)
    await bench.quiesce()
    bench.check_counters()
    assert bench.scrub.stats["repairs_sent"] > 40, bench.scrub.stats


@cocotb.test()
async def uncorrectable_errors_logged(dut):
    """Double-bit errors fill the log in arbitration order, then overflow, never written back."""
    bench = await start(dut, 4)
    bench.plant(30, em.DOUBLE)
    bench.plant(30, em.SINGLE)
    # action rows whose corrected word must not hide the broken one
    action = bench.memories[em.ACTION_ID]
    for _ in range(12):
        row = bench.rng.randrange(action.depth)
        words = bench.rng.sample(range(action.words), 2)
        action.plant(row, words[0], em.SINGLE)
        action.plant(row, words[1], em.DOUBLE)
    bench.key_rate = 0.5
    bench.error_bias = 0.8
    bench.ready_rate = 0.8
    bench.scrub_interval = 1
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
    doubles = sum(len(memory.error_rows(em.DOUBLE)) for memory in bench.all_memories())
    assert doubles > 0
    bench.check_counters()


@cocotb.test()
async def writeback_dropped_after_image_row(dut):
    """An image row that lands after the scrub read cancels the write-back and frees the credit."""
    bench = await start(dut, 5)
    targets = bench.map.ids[:3] + [em.ACTION_ID]
    bench.race = True
    bench.writeback_delay = 12
    bench.send_rate = 1.0
    bench.scrub_interval = 1
    bench.scrub_enable = 1
    bench.key_rate = 0.3
    bench.error_bias = 0.9
    for _ in range(12):
        bench.plant(12, em.SINGLE, targets)
        await bench.run(400)
    await bench.quiesce()
    bench.check_counters()
    dropped = bench.counts["writebacks_dropped"]
    assert dropped > 20, f"only {dropped} write-backs dropped"
    assert bench.counts["writebacks"] > 5


def absent_ids(bench):
    ids = [0x41, 0x7F]
    if bench.map.trees < em.MAX_TREES:
        ids.append(bench.map.trees * em.TREE_MEMS)
    if bench.map.leaf_size < 8:
        ids.append(em.LOCAL_LEAF0 + bench.map.leaf_size)
    return ids


@cocotb.test()
async def injection_control(dut):
    """Injection stays armed until an image row to its memory takes it, and a new command wins."""
    bench = await start(dut, 6)
    rng = bench.rng
    bench.scrub_interval = 1
    bench.scrub_enable = 1
    bench.key_rate = 0.3
    bench.ready_rate = 0.8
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
        # an ID with no memory stays armed while rows go to other memories
        if rng.random() < 0.2:
            bench.inject(rng.choice(absent_ids(bench)), 1, 0, 1)
            for _ in range(3):
                bench.queue_image(rng.choice(bench.map.ids))
            await bench.run(20)
            assert bench.armed is not None
            bench.inject(0, 0, 0, 0, arm=False)
            await bench.run(2)
            assert bench.armed is None
        # rows to other memories leave it armed
        others = [other for other in bench.map.ids if other != mem_id]
        bench.inject(mem_id, two, pos0, pos1)
        await bench.step()
        bench.queue_image(rng.choice(others))
        await bench.run(8)
        assert bench.armed is not None, "taken by a row to another memory"
        if rng.random() < 0.25:
            replace = rng.choice(bench.map.ids)
            bench.inject_on_take = (replace, 0, rng.randrange(16), 0, rng.random() < 0.7)
        bench.queue_image(mem_id)
        for _ in range(300):
            await bench.step()
            if bench.last_injection is not None and bench.last_injection[0] == mem_id:
                break
        else:
            bench.fail("injection never taken")
        _, taken_row = bench.last_injection
        bench.last_injection = None
        await bench.run(SLOT_ENTRY_DELAY + 1)
        if bench.armed is not None:
            bench.inject(0, 0, 0, 0, arm=False)
            await bench.run(2)
        outcomes[max(bench.memories[mem_id].row_errors(taken_row))] += 1
    await bench.quiesce()
    bench.check_counters()
    assert all(outcomes.values()), f"injections by outcome: {outcomes}"
    assert bench.counts["injections_replaced"] > 5


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with errors, repairs, log entries and an armed injection in flight."""
    bench = await start(dut, 7)
    rng = bench.rng
    for _ in range(3):
        bench.plant(20, em.SINGLE)
        bench.plant(10, em.DOUBLE)
        bench.key_rate = 0.5
        bench.ready_rate = 0.7
        bench.scrub_interval = rng.randrange(1, 4)
        bench.scrub_enable = 1
        bench.inject(rng.choice(bench.map.ids), 1, 0, 1)
        for _ in range(4):
            bench.queue_image(rng.choice(bench.map.ids))
        await bench.run(rng.randrange(100, 400))
        # every output at its reset value, with an injection and the scrubber
        # started in the first cycle after it
        await bench.reset(rng.randrange(1, 4), inject=(bench.map.ids[-1], 0, 3, 3))
        assert int(dut.scrub_valid.value) == 0 and int(dut.inj_armed.value) == 0
        assert int(dut.ue_count.value) == 0 and not int(dut.corr_last_valid.value)
        assert int(dut.scrub_passes.value) == 0 and not int(dut.inject_armed.value)
        assert int(dut.corrected.value) == 0 and int(dut.uncorrectable.value) == 0
        await bench.step()
        assert int(dut.inject_armed.value)
        await bench.step()
        assert int(dut.scrub_valid.value)
        await bench.run(300)
        await bench.quiesce()
        bench.check_counters()
        await bench.drain_log()


@cocotb.test()
async def meter_reports(dut):
    """Meter bank reports enter the arbitration by memory ID 0x48 + bank with lane
    bank mod 2, found by the sweep as scrub reports, queue no repair, and a meter
    command takes an injection armed for a bank of the build."""
    bench = await start(dut, 10)
    rng = bench.rng
    bench.plant(30, em.SINGLE)
    bench.plant(10, em.DOUBLE)
    bench.key_rate = 0.2
    bench.error_bias = 0.8
    bench.ready_rate = 0.8
    bench.scrub_interval = 2
    bench.scrub_enable = 1
    for rate in (0.02, 0.3):
        bench.meter_rate = rate
        await bench.run(1500)
        await bench.quiesce()
        bench.check_counters()
        await bench.drain_log()

    # corrected meter reports alone: counted and shown in CORR_LAST, never repaired
    bench.meter_rate = 0.0
    bench.key_rate = 0.0
    repairs = bench.scrub.stats["repairs_queued"]
    for bank in range(bench.banks):
        for sweep in (False, True):
            bench.meter_report(bank, rng.randrange(bench.map.rules), sweep=sweep)
            await bench.run(6)
            bench.check_counters()
            last = (int(dut.corr_last_lane.value), int(dut.corr_last_mem_id.value))
            if last != (bank % 2 if bench.lanes > 1 else 0, em.METER_ID + bank):
                bench.fail(f"last corrected {last} after a report of meter bank {bank}")
    await bench.quiesce()
    assert bench.scrub.stats["repairs_queued"] == repairs, bench.scrub.stats

    # an uncorrectable meter report beside one of a lower memory ID loses to it
    bench.key_report(bench.map.ids[0], 3, uncorrectable=True)
    bench.meter_report(bench.banks - 1, 5, uncorrectable=True, sweep=True)
    await bench.run(6)
    await bench.quiesce()
    bench.check_counters()
    await bench.drain_log()

    # injections into meter banks: taken by the meter, or left armed for a bank the
    # build lacks
    bench.meter_take_rate = 0.2
    for _ in range(12):
        bench.inject(rng.choice(bench.meter_ids), 1, rng.randrange(77), rng.randrange(77))
        for _ in range(200):
            await bench.step()
            if bench.armed is None:
                break
        else:
            bench.fail("meter injection never taken")
    absent = em.METER_ID + bench.banks
    bench.inject(absent, 0, 1, 1)
    await bench.run(60)
    assert bench.armed is not None and bench.armed[0] == absent
    bench.inject(0, 0, 0, 0, arm=False)
    await bench.run(2)
    await bench.quiesce()
    bench.check_counters()
    assert bench.counts["meter_injections"] == 12, bench.counts
    assert bench.counts["meter_reports"] > 200, bench.counts
