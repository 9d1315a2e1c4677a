import cocotb
import pyuvm
from meter_helpers import (
    OP_READ,
    KeyMaker,
    MeterTest,
    Profile,
    host_rules,
    meter_command,
    rate,
    set_profile,
    settle,
)
from skmodel import regs
from skmodel.ecc import ACTION_WORD_STORED
from skmodel.fields import TARGET_ACTION
from skmodel.geometry import MEMORY_ID_ACTION
from skmodel.walker import walk

from env import coverage
from env.clocking import cycle_now, wait_cycles

FIRST_SETS = {
    1: Profile(rate(20), rate(10), 4000, 2000),
    2: Profile(rate(50), rate(30), 9000, 3000, red_drop=True),
}
# settings that the applies toggle between, each very different in colors
SETS = (
    {1: Profile(rate(2), rate(1), 700, 300, red_drop=True), 2: Profile(rate(90), rate(60), 20000, 9000)},
    {1: Profile(rate(60), rate(40), 12000, 6000), 2: Profile(rate(4), rate(2), 1600, 600, red_drop=True)},
)
APPLY_PAIRS = 10
APPLY_ACK_LIMIT = 48
APPLY_GAP = 40
OFFSETS = (-2, -1, 0, 1)
HOT_RULES = 6
BAD_PROFILE = 5
SHARES = {"hot": 0.7, "miss": 0.06, "bad": 0.05, "class0": 0.1, "fail": 0.04}
FRAMES = (64, 1518)
SETTLE = 80


@pyuvm.test()
class MeterApply(MeterTest):
    """METER_APPLY under full load with metered keys in every admitted cycle: pairs
    of applies, the second written right behind the first (once with new settings
    staged between them and once with none), each changing rates, bursts and red
    drop of two profiles. Every result is checked against the model, which takes
    the new settings for keys accepted from each apply's B on, and the test fails
    unless metered keys were accepted at b - 2, b - 1, b and b + 1 of first and of
    second applies. Every second B must come at least 40 cycles after the first,
    and every B within 48 cycles of its handshake. The same traffic holds misses,
    bad keys, hits of class 0 and hits of a rule whose action word is
    uncorrectable, none of them metered: TUSER bits 34:32 of each are zero and
    reads of those rules' meters show them unchanged. Red results are dropped or
    kept as each profile's red-drop bit says."""

    async def body(self):
        rules = self.parameters["RULES"]
        pairs = host_rules(self.RULE_COUNT, rules, f"{self.seed}/rules", (1, 2, 0))
        self.hot = [rule.rule_id for rule, action in pairs if action.rate_class][:HOT_RULES]
        self.class0 = [rule.rule_id for rule, action in pairs if not action.rate_class][:4]
        self.failing = next(
            rule.rule_id for rule, action in pairs
            if action.rate_class and rule.rule_id not in self.hot
        )
        await self.start_meters(pairs, FIRST_SETS, injections=self.action_injection)
        row, word = self.failing_place
        self.reference.model.mark_uncorrectable(MEMORY_ID_ACTION, row, self.image_cycle, word=word)
        before = {rule_id: await self.read_row(rule_id) for rule_id in [self.failing] + self.class0}

        traffic = self.start_traffic(self.mix)
        applies = []
        for index in range(APPLY_PAIRS):
            await wait_cycles(self.dut, self.rng.randint(20, 60))
            applies.append(await self.apply_pair(SETS[index % 2], SETS[(index + 1) % 2], index % 2 == 0))
            seen = self.offsets_seen(applies)
            if index >= 3 and len(seen) == 2 * len(OFFSETS):
                break
        await traffic.stop()
        await settle(self, SETTLE)

        seen = self.offsets_seen(applies)
        for which, offset in sorted(seen):
            coverage.sample_meter_apply_offset(which, offset)
        wanted = {(which, offset) for which in ("first", "second") for offset in OFFSETS}
        assert seen == wanted, f"no metered key at apply offsets {sorted(wanted - seen)}"

        # unmetered results left their meters alone
        for rule_id, row in before.items():
            after = await self.read_row(rule_id)
            assert after == row, f"rule {rule_id}: meter {row} became {after} with no metered key"
        self.sample_unmetered()
        await self.finish_meters()
        coverage.require_bins("sk.meter.unmetered", ["miss", "bad_key", "fail", "class0"], self.coverage_start)
        coverage.require_bins("sk.meter.result", ["red", "red_dropped"], self.coverage_start)

    async def read_row(self, rule_id):
        _, row = await meter_command(self.control, OP_READ, rule_id)
        return row

    def action_injection(self, image):
        """The action word of the failing rule, with two bits flipped as it is written."""
        key = KeyMaker(image.rules, "action").key(self.failing, 100)
        _, row, word = walk(image, key, strict=False).action_read(self.reference.geometry)
        positions = (ACTION_WORD_STORED * word + 3, ACTION_WORD_STORED * word + 17)
        self.failing_place = (row, word)
        self.image_cycle = cycle_now()
        return {(TARGET_ACTION, row): (regs.INJECT_WORD(MEMORY_ID_ACTION, 1, 1), positions)}

    def mix(self, count):
        rng = self.rng
        keys = []
        kinds = list(SHARES)
        weights = [SHARES[kind] for kind in kinds]
        for kind in rng.choices(kinds, weights=weights, k=count):
            frame = rng.randint(*FRAMES)
            if kind == "hot":
                keys.append(self.maker.key(rng.choice(self.hot), frame))
            elif kind == "miss":
                keys.append(self.maker.miss(frame))
            elif kind == "bad":
                keys.append(self.maker.key(rng.choice(self.hot), frame, profile=BAD_PROFILE))
            elif kind == "class0":
                keys.append(self.maker.key(rng.choice(self.class0), frame))
            else:
                keys.append(self.maker.key(self.failing, frame))
        return keys

    async def apply_pair(self, first, second, staged_between):
        """Two applies, the second written right behind the first; returns both B
        cycles."""
        control = self.control
        for number, profile in first.items():
            await set_profile(control, number, profile)
        if staged_between:
            first_b = await control.meter_apply()
            for number, profile in second.items():
                await set_profile(control, number, profile)
            second_b = await control.meter_apply()
        else:
            tasks = [cocotb.start_soon(control.meter_apply()) for _ in range(2)]
            first_b = await tasks[0]
            second_b = await tasks[1]
        assert second_b - first_b >= APPLY_GAP, (
            f"second METER_APPLY answered {second_b - first_b} cycles after the first"
        )
        for b_cycle in (first_b, second_b):
            record = self.apply_record(b_cycle)
            handshake = max(record.aw_cycle, record.w_cycle)
            assert b_cycle - handshake <= APPLY_ACK_LIMIT, (
                f"METER_APPLY answered {b_cycle - handshake} cycles after its handshake"
            )
        return first_b, second_b

    def apply_record(self, b_cycle):
        for record in reversed(self.env.csr.writes):
            if record.address == regs.METER_APPLY and record.b_cycle == b_cycle:
                return record
        raise AssertionError(f"no METER_APPLY write answered in cycle {b_cycle}")

    def offsets_seen(self, applies):
        cycles = {entry.cycle for entry in self.log.metered()}
        seen = set()
        for first_b, second_b in applies:
            for which, b_cycle in (("first", first_b), ("second", second_b)):
                for offset in OFFSETS:
                    if b_cycle + offset in cycles:
                        seen.add((which, offset))
        return seen

    def sample_unmetered(self):
        class0 = set(self.class0)
        for entry in self.log.entries:
            if entry.metered:
                continue
            values = entry.expected
            if values["err_bad_key"]:
                coverage.sample_meter_unmetered("bad_key")
            elif values["err_uncorrectable"]:
                coverage.sample_meter_unmetered("fail")
            elif not values["hit"]:
                coverage.sample_meter_unmetered("miss")
            elif values["rule_id"] in class0:
                coverage.sample_meter_unmetered("class0")
