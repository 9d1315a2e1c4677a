import cocotb
from harness import RandomBench, expect

PROFILES = 16
RULE_ID_BITS = 15
FRAME_BITS = 16
CLASS_BITS = 4
REQ_BITS = 1 + RULE_ID_BITS + FRAME_BITS
RATE_CLASS_BITS = 1 + CLASS_BITS
PROFILE_BITS = 1 + 25 + 25 + 31 + 31
ROW_BITS = 32 + 32 + CLASS_BITS
FINISH_MASK = (1 << 32) - 1
FRAC_BITS = 24
MEM_ID_METER = 0x48
CODEWORD_BITS = 76
OP_READ, OP_WRITE, OP_RESET = 0, 1, 2
GREEN, YELLOW, RED = 0, 1, 2
HOT_RULES = 3
# a key reaches the select stage two cycles after the action read, and the result
# stage three after that
SELECT_DELAY = 2
RESULT_DELAY = 3
WINDOW = 5
SLOTS = 8


def pack_row(rate_class, peak_finish, commit_finish):
    return (commit_finish << 36) | (peak_finish << 4) | rate_class


class Bench(RandomBench):
    INPUTS = ("i_req", "i_class", "i_apply", "i_cmd", "i_inj_arm")

    def __init__(self, dut):
        super().__init__(dut)
        self.rules = int(dut.RULES.value)
        self.lanes = int(dut.LANES.value)
        self.hot = self.rng.sample(range(self.rules), HOT_RULES)
        self.key_rate = 0.9
        self.command_rate = 0.05
        self.inject_rate = 0.0
        self.count = {"keys": 0, "metered": 0, "reads": 0, "writes": 0, "applies": 0,
                      "same_beat": 0, "injections": 0, "uncorrectable": 0}
        self.colors = [0, 0, 0]
        self.distances = dict.fromkeys(range(1, WINDOW + 2), 0)
        self.profiles = 0
        self.sweep = 1
        self.reset_state()

    def reset_state(self):
        self.pending = [[] for _ in range(SELECT_DELAY)]
        self.results = [[] for _ in range(RESULT_DELAY)]
        self.last_metered = {}
        self.command = None
        self.command_taken = False
        self.armed = 0

    async def start(self):
        self.new_profiles()
        self.drive("i_profiles", self.profiles)
        self.drive("i_sweep_enable", self.sweep)
        await super().start()

    async def restart(self):
        self.reset_state()
        start = self.cycle
        while not int(self.dut.init_done.value):
            await self.next_cycle()
            expect(self.cycle - start <= self.rules + 8, "initialization never ended")

    def new_profiles(self):
        rng = self.rng
        value = 0
        for k in range(1, PROFILES):
            peak_rate = rng.randrange(1 << FRAC_BITS, 96 << FRAC_BITS)
            commit_rate = rng.randrange(0, peak_rate)
            peak_burst = rng.randrange(1000, 30000)
            commit_burst = rng.randrange(0, peak_burst)
            red_drop = rng.randrange(2)
            profile = ((((red_drop << 25 | commit_burst) << 25 | peak_burst) << 31 | commit_rate)
                       << 31 | peak_rate)
            value |= profile << (k * PROFILE_BITS)
        self.profiles = value

    def length(self):
        roll = self.rng.random()
        if roll < 0.1:
            return self.rng.choice((0, 1, 0xFFFF))
        return self.rng.randrange(40, 1519)

    def rule_id(self):
        rule = self.rng.choice(self.hot) if self.rng.random() < 0.85 else \
            self.rng.randrange(self.rules)
        # rule IDs at and above RULES share the row of rule_id mod RULES
        if self.rules < 1 << RULE_ID_BITS and self.rng.random() < 0.1:
            rule += self.rules * self.rng.randrange(1, (1 << RULE_ID_BITS) // self.rules)
        return rule

    def check(self):
        dut = self.dut
        if self.command_taken and int(dut.cmd_rsp.value) >> (ROW_BITS + 1) & 1:
            op = self.command[0]
            self.count["reads" if op == OP_READ else "writes"] += 1
            self.command = None
            self.command_taken = False
        if self.armed and int(dut.inj_taken.value):
            self.armed = 0
            self.count["injections"] += 1
        for lane in self.results.pop(0):
            rsp = int(dut.rsp[lane].value)
            if rsp & 1:
                self.count["uncorrectable"] += 1
            else:
                self.colors[rsp >> 2] += 1

    def stimulate(self):
        rng = self.rng
        dut = self.dut
        self.idle()
        self.drive("i_profiles", self.profiles)

        # keys at the action read, their class two cycles later
        req = 0
        rows = []
        beat = []
        if self.cycle % SLOTS != SLOTS - 1:
            for lane in range(self.lanes):
                if rng.random() < self.key_rate:
                    rule, length = self.rule_id(), self.length()
                    req |= ((1 << (RULE_ID_BITS + FRAME_BITS)) | rule << FRAME_BITS | length) \
                        << (lane * REQ_BITS)
                    rows.append((lane, rule % self.rules))
                    self.count["keys"] += 1
        self.drive("i_req", req)
        self.pending.append(rows)
        selected = self.pending.pop(0)
        classes = 0
        for lane, row in selected:
            if rng.random() < 0.9:
                rate_class = rng.randrange(1, PROFILES) if rng.random() < 0.3 else \
                    rng.choice((1, 2))
                classes |= ((1 << CLASS_BITS) | rate_class) << (lane * RATE_CLASS_BITS)
                self.count["metered"] += 1
                distance = self.cycle - self.last_metered.get(row, -100)
                if distance in self.distances:
                    self.distances[distance] += 1
                self.last_metered[row] = self.cycle
                beat.append(row)
        self.results.append([lane for lane, _ in selected if classes >> (lane * RATE_CLASS_BITS
                                                                          + CLASS_BITS) & 1])
        self.count["same_beat"] += int(len(beat) == 2 and beat[0] == beat[1])
        self.drive("i_class", classes)

        # a staged profile set, applied when the meter takes it
        if int(dut.apply_ready.value) and rng.random() < 0.01:
            self.drive("i_apply", 1)
            self.count["applies"] += 1
        elif rng.random() < 0.01:
            self.new_profiles()
        if not self.inject_rate and rng.random() < 0.002:
            self.sweep ^= 1
        self.drive("i_sweep_enable", self.sweep)

        # one command at a time, held until taken and done
        if self.command is None and int(dut.cmd_ready.value) and rng.random() < self.command_rate:
            op = rng.choice((OP_READ, OP_READ, OP_WRITE, OP_RESET))
            rule = rng.choice(self.hot)
            row = pack_row(rng.randrange(16), rng.randrange(1 << 22), rng.randrange(1 << 22))
            self.command = (op, rule, row)
            if self.inject_rate and op != OP_READ and not self.armed and \
                    rng.random() < self.inject_rate:
                bank = rng.randrange(self.lanes * self.lanes)
                two = rng.randrange(2)
                pos0, pos1 = rng.sample(range(CODEWORD_BITS), 2)
                self.armed = ((((1 << 7 | MEM_ID_METER + bank) << 1 | two) << 10 | pos1) << 10
                              | pos0) << 1
        if self.command is not None and not self.command_taken:
            op, rule, row = self.command
            self.drive("i_cmd", (((1 << 2 | op) << RULE_ID_BITS | rule) << ROW_BITS) | row)
            self.command_taken = bool(int(dut.cmd_ready.value))
        self.drive("i_inj_arm", self.armed)


@cocotb.test()
async def test_meter_order_random(dut):
    """Back-to-back keys on a few rules with commands, applies and sweeps, checked by
    the order assertions against their one-update-at-a-time shadow."""
    bench = Bench(dut)
    await bench.start()

    # keys in nearly every free cycle, then sparse keys with many commands, then
    # injected errors with the sweep off, so that keys find them, then a reset in
    # traffic
    await bench.run(3000)
    bench.key_rate, bench.command_rate = 0.4, 0.3
    await bench.run(1500)
    bench.key_rate, bench.command_rate, bench.inject_rate = 0.3, 0.2, 0.5
    bench.sweep = 0
    await bench.run(1500)
    bench.inject_rate, bench.sweep = 0.0, 1
    await bench.reset(2)
    await bench.run(2000)

    dut._log.info("counts %s, colors %s, metered keys at distances %s", bench.count,
                  bench.colors, bench.distances)
    expect(bench.count["metered"] >= 3000, "too few metered keys")
    expect(all(count >= 100 for count in bench.distances.values()),
           f"too few metered keys at some distance: {bench.distances}")
    expect(bench.count["reads"] >= 100, "too few read commands")
    expect(bench.count["writes"] >= 100, "too few write and reset commands")
    expect(bench.count["applies"] >= 5, "too few applies")
    expect(all(count >= 100 for count in bench.colors), f"too few of some color: {bench.colors}")
    expect(bench.count["injections"] >= 10, "too few injected errors")
    expect(bench.count["uncorrectable"] >= 5, "too few keys on an uncorrectable row")
    if bench.lanes > 1:
        expect(bench.count["same_beat"] >= 100, "too few beats with both lanes on one row")
