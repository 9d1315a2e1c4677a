import itertools

import pyuvm
from meter_helpers import (
    COLORS,
    OP_WRITE,
    MeterTest,
    Profile,
    forwarding_bins,
    host_rules,
    meter_command,
    rate,
    sample_bins,
    with_classes,
)
from skmodel.meter import MeterProfile, MeterRow, apply_key

from env import coverage

PROFILE_SETS = 3
ROUND_BEATS = 800
ROUNDS = 15
# hot-rule keys per lane and cycle in the rounds of each hot rule
HOT_SHARES = (0.3, 0.12, 0.05)
HOT_FRAMES = (64, 512)
FILLER_FRAMES = (64, 1518)
MISS_SHARE = 0.05
PAIR_CLASS = 4
PAIR_BURSTS = (4000, 2000)
PAIR_FINISHES = (0, 700, 1500, 2600, 3500)
PAIR_FRAMES = (300, 900, 1600, 2500, 4200, 0)


def stream_profile(share, lanes):
    """Rates that make a third of a hot rule's bytes green, a third yellow and the
    rest red, for ``share`` of the keys of each lane."""
    offered = lanes * share * 7 / 8 * sum(HOT_FRAMES) / 2
    return Profile(rate(2 * offered / 3), rate(offered / 3), 1500, 800)


@pyuvm.test()
class MeterForwarding(MeterTest):
    """Hits on one rule at every distance from 1 to 8 cycles among keys on other
    rules, misses and class-0 hits, in one lane or in both, with every color at
    every distance. With two lanes, also both lanes of a beat on one meter in every
    pair of colors, each from a row set by a meter write command and a profile whose
    clocks stand still, so the two frames decide the colors alone."""

    async def body(self):
        rules = self.parameters["RULES"]
        pairs = host_rules(self.RULE_COUNT, rules, f"{self.seed}/rules", (1, 2, 3, 0, 5))
        hot = [rule.rule_id for rule, action in pairs if action.rate_class == 1][:PROFILE_SETS]
        pair_rule = next(rule.rule_id for rule, action in pairs if action.rate_class == 5)
        classes = {rule_id: 1 + index for index, rule_id in enumerate(hot)}
        classes[pair_rule] = PAIR_CLASS
        pairs = with_classes(pairs, classes)
        profiles = {1 + index: stream_profile(share, self.lanes) for index, share in enumerate(HOT_SHARES)}
        profiles[PAIR_CLASS] = Profile(0, 0, *PAIR_BURSTS)
        profiles[5] = Profile(rate(40), rate(20), 9000, 4000)
        await self.start_meters(pairs, profiles)
        self.hot = hot
        others = [rule.rule_id for rule, _ in pairs if rule.rule_id not in hot and rule.rule_id != pair_rule]
        self.others = others

        # random streams until every bin of this lane count is seen
        wanted = self.wanted_bins()
        for round_index in range(ROUNDS):
            which = round_index % PROFILE_SETS
            await self.send_beats(self.stream(hot[which], HOT_SHARES[which]))
            await self.drain()
            missing = wanted - forwarding_bins(self.log.entries, self.lanes, rules)
            self.logger.info(f"round {round_index}: {len(missing)} forwarding bins missing")
            if not missing:
                break
        sample_bins(forwarding_bins(self.log.entries, self.lanes, rules))
        assert not missing, f"forwarding bins never reached: {sorted(missing)[:12]}"

        if self.lanes == 2:
            await self.color_pairs(pair_rule, profiles[PAIR_CLASS])
        await self.finish_meters()
        patterns = ["one_lane"] if self.lanes == 1 else ["lane0_lane0", "lane0_lane1", "lane1_lane0", "lane1_lane1"]
        coverage.require_bins(
            "sk.meter.forwarding",
            [f"{pattern}.d{distance}.{color}" for pattern in patterns
             for distance in range(1, 9) for color in COLORS],
            self.coverage_start,
        )

    def wanted_bins(self):
        if self.lanes == 1:
            patterns = ["one_lane"]
        else:
            patterns = ["lane0_lane0", "lane0_lane1", "lane1_lane0", "lane1_lane1"]
        wanted = {
            ("forwarding", pattern, distance, color)
            for pattern in patterns for distance in range(1, 9) for color in COLORS
        }
        if self.lanes == 2:
            wanted |= {("forwarding", "same_beat", 0, color) for color in COLORS}
        return wanted

    def stream(self, hot_rule, share):
        rng = self.rng
        beats = []
        for _ in range(ROUND_BEATS):
            lanes = []
            for _ in range(self.lanes):
                roll = rng.random()
                if roll < share:
                    lanes.append(self.maker.key(hot_rule, rng.randint(*HOT_FRAMES)))
                elif roll < share + MISS_SHARE:
                    lanes.append(self.maker.miss())
                else:
                    lanes.append(self.maker.key(rng.choice(self.others), rng.randint(*FILLER_FRAMES)))
            beats.append(lanes)
        return beats

    async def color_pairs(self, rule_id, profile):
        """Both lanes on one meter in every pair of colors."""
        control = self.control
        peak, commit = await control.meter_clock(PAIR_CLASS)
        assert (peak, commit) == (0, 0), f"clocks of a profile at rate 0 read {peak}, {commit}"
        model_profile = MeterProfile(0, 0, profile.peak_burst, profile.commit_burst, False)
        for first, second, row, frames in pair_cases(model_profile):
            await meter_command(control, OP_WRITE, rule_id, row)
            keys = [self.maker.key(rule_id, frames[0]), self.maker.key(rule_id, frames[1])]
            await self.send_beats([keys])
            await self.drain()
            lanes = [entry for entry in self.log.entries[-2:] if entry.rule_id == rule_id]
            colors = tuple(entry.color for entry in lanes)
            assert len(lanes) == 2 and colors == (first, second), (
                f"pair {COLORS[first]}, {COLORS[second]} from row {row} and frames {frames} "
                f"gave colors {colors}"
            )
            if (first, second) == (2, 0):
                assert frames[1] < frames[0], "lane 1's frame of the red-green pair is not smaller"
        sample_bins(forwarding_bins(self.log.entries, self.lanes, self.rules))
        coverage.require_bins(
            "sk.meter.lane_pair",
            [f"{first}.{second}" for first in COLORS for second in COLORS],
            self.coverage_start,
        )


def pair_cases(profile):
    """A row and two frames for each pair of colors, lane 0 then lane 1, found with
    the model's arithmetic at clocks of zero. Rows with a debt and frames within
    the burst are taken where they give the pair."""
    cases = {}
    for peak_finish, commit_finish, first, second in itertools.product(
        PAIR_FINISHES, PAIR_FINISHES, PAIR_FRAMES, PAIR_FRAMES
    ):
        if commit_finish > peak_finish:
            continue
        row = MeterRow(PAIR_CLASS, peak_finish, commit_finish)
        color0, after = apply_key(row, PAIR_CLASS, first, 0, 0, profile)
        color1, _ = apply_key(after, PAIR_CLASS, second, 0, 0, profile)
        longer = (first > profile.peak_burst) + (second > profile.peak_burst)
        rank = (longer, peak_finish == 0, commit_finish == 0)
        if (color0, color1) not in cases or rank < cases[(color0, color1)][0]:
            cases[(color0, color1)] = (rank, row, (first, second))
    missing = [(a, b) for a in range(3) for b in range(3) if (a, b) not in cases]
    assert not missing, f"no row and frames give the color pairs {missing}"
    return [(first, second, *cases[(first, second)][1:]) for first in range(3) for second in range(3)]
