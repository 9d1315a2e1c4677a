import pyuvm
from meter_helpers import (
    OP_READ,
    OP_RESET,
    KeyMaker,
    MeterTest,
    Profile,
    host_rules,
    meter_command,
    place_keys,
    read_log,
    settle,
)
from skmodel import regs
from skmodel.ecc import ACTION_WORD_STORED
from skmodel.fields import TARGET_ACTION
from skmodel.geometry import MEMORY_ID_ACTION
from skmodel.walker import walk

from env import coverage
from env.clocking import cycle_now

METER_CLASS = 1
# clocks that stand still, so every update of the rule shows in the colors after it
PROFILES = {METER_CLASS: Profile(0, 0, 40_000, 20_000), 2: Profile(0, 0, 20_000, 9000)}
ROUNDS = 4
BEATS = 24
SETTLE = 40


@pyuvm.test()
class MeterActionFail(MeterTest):
    """Both lanes of a beat on one metered rule while one lane's copy of the rule's
    action word is uncorrectable: first lane 1's copy, then, after a commit of a
    tree whose copy in lane 0 is bad instead, lane 0's. The failing lane's key gets
    the fail action and is not metered, and the other lane's update must be kept,
    alone in its beat or beside the failing key, at distances of 1 to 3 cycles.
    The profile's clocks stand still and its buckets are large, so each update
    moves the colors of the keys after it, and every color and each read of the
    row is checked against the model."""

    async def body(self):
        assert self.lanes == 2, "the test is set for two lanes"
        rules = self.parameters["RULES"]
        pairs = host_rules(self.RULE_COUNT, rules, f"{self.seed}/rules", (METER_CLASS, 2, 0))
        self.rule = next(rule.rule_id for rule, action in pairs if action.rate_class == METER_CLASS)
        self.bad_lane = 1
        await self.start_meters(pairs, PROFILES, injections=self.action_injection)
        self.mark()
        self.bad_lane = 0
        other = await self.write_tree(pairs, 1, injections=self.action_injection)
        self.mark()
        await self.stream(failing_lane=1)
        await self.switch(other)
        await self.stream(failing_lane=0)
        await self.finish_meters()
        coverage.sample_meter_error("action_uncorrectable")

    def action_injection(self, image):
        """The rule's action word, with two bits flipped in one lane's copy."""
        key = KeyMaker(image.rules, "action").key(self.rule, 100)
        _, row, word = walk(image, key, strict=False).action_read(self.reference.geometry)
        positions = (ACTION_WORD_STORED * word + 4, ACTION_WORD_STORED * word + 20)
        self.place = (row, word)
        word_value = regs.INJECT_LANE_WORD(MEMORY_ID_ACTION, 1, 1, self.bad_lane)
        return {(TARGET_ACTION, row): (word_value, positions)}

    def mark(self):
        row, word = self.place
        self.reference.model.mark_uncorrectable(MEMORY_ID_ACTION, row, cycle_now(), word=word, lane=self.bad_lane)

    async def stream(self, failing_lane):
        control = self.control
        metered_lane = 1 - failing_lane
        for round_index in range(ROUNDS):
            await meter_command(control, OP_RESET, self.rule)
            placements = {}
            offset = 0
            for index in range(BEATS):
                pattern = (index + round_index) % 4
                lanes = [self.maker.key(self.rule, self.rng.randint(500, 3000)) for _ in range(2)]
                if pattern == 1:
                    lanes[failing_lane] = None
                elif pattern == 2:
                    lanes[metered_lane] = None
                placements[offset] = lanes
                offset += 1 + (index + round_index) % 3
            start_entries = len(self.log.entries)
            await place_keys(self, placements)
            await settle(self, SETTLE)
            await read_log(control)
            await meter_command(control, OP_READ, self.rule)

            results = self.log.entries[start_entries:]
            for entry in results:
                if entry.lane == failing_lane:
                    assert entry.expected["err_uncorrectable"] and not entry.metered, (
                        f"key in lane {failing_lane} accepted in cycle {entry.cycle} does not fail"
                    )
                else:
                    assert entry.metered, f"key in lane {metered_lane} accepted in cycle {entry.cycle} not metered"
            colors = {entry.color for entry in results if entry.metered}
            assert len(colors) > 1, f"the metered lane's keys all took color {colors}, so updates do not show"
