import random
import time

import pytest

from skmodel.fields import Action, Key, Result, Rule
from skmodel.meter import FULL_ROW, GREEN, RED, YELLOW, MeterProfile, MeterRow
from skmodel.metering import OKAY, OP_READ, OP_RESET, OP_WRITE, SLVERR
from skmodel.refmodel import ModelError, RefModel
from skmodel.token_bucket import TwoRateMarker

ONE_BYTE = 1 << 24
FAIL = Action(verdict=2, queue=9, flow_mark=0xFA11)
FAIL_HOP = 0xBAD
RULES = 1024
APPLIED = 10
START = 200


def action(rate_class, verdict=1):
    return Action(verdict=verdict, rate_class=rate_class, flow_mark=rate_class)


def metered_model(lanes=1, classes=(3,), sweep=False):
    """Rules 1 to 8 on dst_port 1 to 8 with rate class 3 (or the class list in
    turn), rule 9 of class 0; profiles applied in cycle APPLIED."""
    model = RefModel(profiles=4, trees=1, leaf_size=8, rules=RULES, spill=16, lanes=lanes)
    model.set_fail_action(FAIL, 0)
    model.set_fail_next_hop(FAIL_HOP, 0)
    pairs = [
        (Rule(rule_id=rule, dst_port_lo=rule, dst_port_hi=rule), action(classes[(rule - 1) % len(classes)]))
        for rule in range(1, 9)
    ]
    pairs.append((Rule(rule_id=9, dst_port_lo=9, dst_port_hi=9), action(0)))
    model.commit(0, 1, trees={0: pairs})
    if not sweep:
        model.set_meter_sweep(False, 2)
    return model


def stage(model, rate_class=3, peak=(1, 3000), commit=(1, 1500), red_drop=False):
    model.stage_meter_profile(
        rate_class, MeterProfile(peak[0] * ONE_BYTE, commit[0] * ONE_BYTE, peak[1], commit[1], red_drop)
    )


def key(rule, length, tag=0):
    return Key(profile=0, dst_port=rule, frame_length=length, tag=tag)


def color(result):
    assert result.metered, result
    return result.color


def two_lanes(model, cycle, first, second):
    return model.beat(cycle, [first, second])


# colors against the token bucket, in key order


@pytest.mark.parametrize("seed", range(6))
def test_two_lane_streams_match_a_token_bucket_per_rule(seed):
    rng = random.Random(f"lanes/{seed}")
    model = metered_model(lanes=2, classes=(3, 5))
    stage(model, 3, peak=(rng.choice((1, 2, 4)), 3000), commit=(1, rng.choice((0, 1500, 2000))))
    stage(model, 5, peak=(3, 9018), commit=(2, 4000))
    model.meter_apply(APPLIED)
    profiles = {3: model.meters.profile(3, APPLIED), 5: model.meters.profile(5, APPLIED)}
    markers = {
        rule: TwoRateMarker(
            profiles[3 if rule % 2 else 5].peak_rate,
            profiles[3 if rule % 2 else 5].commit_rate,
            profiles[3 if rule % 2 else 5].peak_burst,
            profiles[3 if rule % 2 else 5].commit_burst,
        )
        for rule in range(1, 5)
    }
    ticked = dict.fromkeys(markers, APPLIED)
    cycle = START
    checked = 0
    for _ in range(1500):
        cycle += rng.choice((1, 1, 1, 2, 5))
        lanes = [key(rng.randrange(1, 5), rng.choice((64, 600, 1500, 9000))) for _ in range(2)]
        if rng.random() < 0.3:
            lanes[1] = key(lanes[0].dst_port, rng.choice((64, 1500)))
        for lane, result in enumerate(model.beat(cycle, lanes)):
            rule = lanes[lane].dst_port
            markers[rule].tick(cycle - ticked[rule])
            ticked[rule] = cycle
            assert color(result) == markers[rule].mark(lanes[lane].frame_length), (seed, cycle, lane)
            checked += 1
    counts = model.color_counts()
    assert sum(counts.values()) == checked
    assert min(counts.values()) > 0


def test_unmetered_results_and_counters():
    model = metered_model()
    stage(model)
    model.meter_apply(APPLIED)
    assert model.result(key(9, 100), START) == Result(rule_id=9, hit=1, action=action(0))
    assert not model.result(key(30, 100), START + 1).metered
    bad = model.result(Key(profile=7, dst_port=1, frame_length=64), START + 2)
    assert bad.err_bad_key and not bad.metered
    assert model.color_counts() == {13: 0, 14: 0, 15: 0}


def test_profile_never_applied_colors_every_frame_red():
    model = metered_model()
    assert color(model.result(key(1, 0), START)) == GREEN
    assert color(model.result(key(1, 1), START + 1)) == RED
    assert model.meter_row(1) == MeterRow(3, 0, 0)


def test_red_drop_of_the_profile_in_force_at_acceptance():
    model = metered_model()
    stage(model, peak=(0, 100), commit=(0, 100), red_drop=True)
    model.meter_apply(APPLIED)
    stage(model, peak=(0, 100), commit=(0, 100), red_drop=False)
    model.meter_apply(APPLIED + 40)
    dropped = model.result(key(1, 200, tag=4), APPLIED + 39)
    assert (dropped.color, dropped.action.verdict, dropped.hit, dropped.rule_id) == (RED, 0, 1, 1)
    assert (dropped.action.rate_class, dropped.action.flow_mark) == (3, 3)
    kept = model.result(key(1, 200), APPLIED + 40)
    assert (kept.color, kept.action.verdict) == (RED, 1)


def test_apply_changes_the_rates_from_its_own_cycle():
    model = metered_model()
    stage(model, peak=(2, 100), commit=(1, 100))
    model.meter_apply(APPLIED)
    stage(model, peak=(5, 100), commit=(0, 100))
    model.meter_apply(APPLIED + 50)
    assert model.meter_clock(3, APPLIED + 50 + 36) == (100, 50)
    assert model.meter_clock(3, APPLIED + 60 + 36) == (150, 50)
    assert model.meter_clock(3, APPLIED + 35) == (0, 0)
    # the debt of a bucket survives the apply
    assert color(model.result(key(1, 100), APPLIED + 49)) == GREEN
    assert color(model.result(key(1, 100), APPLIED + 50)) == RED
    assert color(model.result(key(1, 100), APPLIED + 70)) == YELLOW


def test_lane_one_applies_to_the_row_lane_zero_left():
    model = metered_model(lanes=2)
    stage(model, peak=(1, 1000), commit=(1, 1000))
    model.meter_apply(APPLIED)
    first, second = two_lanes(model, START, key(1, 600), key(1, 600))
    assert (color(first), color(second)) == (GREEN, RED)
    first, second = two_lanes(model, START + 1000, key(1, 600), key(2, 600))
    assert (color(first), color(second)) == (GREEN, GREEN)
    # only lane 1 metered: lane 0 leaves the meter alone
    first, second = two_lanes(model, START + 2000, key(9, 600), key(1, 900))
    assert (first.metered, color(second)) == (0, GREEN)


# commands by their B cycle


def test_command_is_ordered_by_its_b_cycle():
    model = metered_model()
    stage(model, peak=(0, 1000), commit=(0, 1000))
    model.meter_apply(APPLIED)
    b = START + 100
    assert color(model.result(key(1, 800), b - 41)) == GREEN
    _, outcomes = model.meter_command(b, OP_READ, 1)
    assert outcomes == {(OKAY, MeterRow(3, 800, 800))}
    assert color(model.result(key(1, 800), b - 39)) == RED

    b += 100
    model.result(key(2, 800), b - 41)
    model.meter_command(b, OP_RESET, 2)
    assert color(model.result(key(2, 800), b - 39)) == GREEN
    assert not model.meters.conflicts


def test_key_metered_in_b_minus_40_is_a_conflict():
    model = metered_model()
    model.result(key(1, 0), START)
    model.meter_command(START + 40, OP_RESET, 5)
    assert model.meters.conflicts
    with pytest.raises(ModelError):
        model.meter_command(START + 39, OP_RESET, 5)


def test_write_command_sets_the_row():
    model = metered_model()
    stage(model, peak=(0, 1000), commit=(0, 500))
    model.meter_apply(APPLIED)
    model.meter_command(START, OP_WRITE, 1, MeterRow(3, 400, 0))
    assert model.meter_row(1) == MeterRow(3, 400, 0)
    result = model.result(key(1, 600), START + 10)
    assert color(result) == YELLOW
    assert model.meter_row(1) == MeterRow(3, 1000, 0)
    with pytest.raises(ModelError):
        model.meter_command(START + 100, OP_WRITE, 1)
    with pytest.raises(ModelError):
        model.meter_command(START + 100, 3, 1)


# errors of the meter banks


def inject(model, cycle, rule, positions, bank=0, row=MeterRow(3, 0, 0)):
    model.meter_command(cycle, OP_WRITE, rule, row, injection=(bank, positions))
    return cycle - 40


def failed(result):
    return result == Result(tag=result.tag, err_uncorrectable=1, action=FAIL, next_hop=FAIL_HOP)


def test_one_lane_uncorrectable_row_fails_one_key_and_is_rewritten_full():
    model = metered_model()
    stage(model, peak=(0, 2000), commit=(0, 2000))
    model.meter_apply(APPLIED)
    place = inject(model, START + 200, 1, (3, 60), row=MeterRow(3, 5, 5))
    # a key inside the window of the write takes its row and ignores the bank
    assert color(model.result(key(1, 100), place + 5)) == GREEN
    assert model.meter_log() == []
    place = inject(model, START + 300, 1, (3, 60), row=MeterRow(3, 5, 5))
    first = model.result(key(1, 100, tag=7), place + 6)
    assert failed(first) and first.tag == 7
    assert model.meter_row(1) == FULL_ROW
    assert color(model.result(key(1, 2000), place + 7)) == GREEN
    assert color(model.result(key(1, 100), place + 30)) == RED
    assert model.meter_log() == [1 << 31 | 0x48 << 16 | 1]
    assert model.color_counts() == {13: 2, 14: 0, 15: 1}


def test_injection_past_the_codeword_flips_nothing():
    model = metered_model()
    place = inject(model, START, 2, (76, 200))
    assert color(model.result(key(2, 0), place + 10)) == GREEN
    place = inject(model, START + 100, 2, (75, 75))
    assert color(model.result(key(2, 0), place + 10)) == GREEN
    assert model.meter_corrected() == [1 << 31 | 0x48 << 16 | 2]


def test_corrected_bank_of_the_other_writer_reports_at_every_read():
    model = metered_model(lanes=2)
    # bank 2 is writer 1's row that lane 0 reads
    place = inject(model, START, 4, (9,), bank=2)
    lanes = [key(4, 0), None]
    for offset in (6, 20, 40):
        assert color(model.beat(place + offset, lanes)[0]) == GREEN
    assert model.meter_corrected() == [1 << 31 | 0x4A << 16 | 4]
    assert len(model.meters.taken("corrected")) == 3
    # lane 1 writes writer 1's banks clean
    model.beat(place + 60, [None, key(4, 0)])
    model.beat(place + 80, lanes)
    assert len(model.meters.taken("corrected")) == 3


def test_faulty_row_with_the_sweep_running_is_not_predicted():
    model = metered_model(sweep=True)
    place = inject(model, START, 1, (3, 4))
    with pytest.raises(ModelError):
        model.result(key(1, 0), place + 10)


def test_corrected_row_with_the_sweep_running_gives_results_but_no_counts():
    model = metered_model(sweep=True)
    place = inject(model, START, 1, (3,))
    assert color(model.result(key(1, 0), place + 10)) == GREEN
    with pytest.raises(ModelError):
        model.meter_corrected()


def test_read_command_of_an_uncorrectable_row():
    model = metered_model()
    place = inject(model, START, 6, (0, 1), row=MeterRow(3, 9, 9))
    _, outcomes = model.meter_command(place + 60, OP_READ, 6)
    assert outcomes == {(SLVERR, FULL_ROW)}
    assert model.meter_log() == [1 << 31 | 1 << 30 | 0x48 << 16 | 6]
    assert color(model.result(key(6, 0), place + 70)) == GREEN


def repeat_failure(place):
    model = metered_model(lanes=2)
    stage(model, peak=(0, 60_000), commit=(0, 60_000))
    model.meter_apply(APPLIED)
    inject(model, place + 40, 3, (10, 11), bank=1, row=MeterRow(3, 100, 100))
    model.beat(place + 10, [key(5, 64), key(3, 64, tag=1)])
    model.beat(place + 12, [None, key(3, 500)])
    return model


def test_two_lane_uncorrectable_read_and_its_repair():
    model = metered_model(lanes=2)
    stage(model, peak=(0, 60_000), commit=(0, 60_000))
    model.meter_apply(APPLIED)
    # bank 1 is writer 0's row that lane 1 reads
    place = inject(model, START, 3, (10, 11), bank=1, row=MeterRow(3, 100, 100))
    a = place + 10
    first, other = model.beat(a, [key(5, 64), key(3, 64, tag=1)])
    assert failed(other) and color(first) == GREEN
    assert model.meter_log() == [1 << 31 | 1 << 24 | 0x49 << 16 | 3]
    # taken by forwarding, whatever the repair did
    assert color(model.beat(a + 2, [None, key(3, 500)])[1]) == GREEN
    # a read of the memory before the repair fails again, one after it does not
    with pytest.raises(ModelError):
        model.beat(a + 9, [None, key(3, 500)])
    model = repeat_failure(place)
    choices = model.beat(a + 9, [None, key(3, 500)], choices=True)[1]
    assert sorted((result.err_uncorrectable, result.color) for result in choices) == [(0, GREEN), (1, 0)]
    open_lane = model.meter_outcomes[1][2]
    model.meter_observe(open_lane, choices[0] if choices[0].err_uncorrectable else choices[1])
    assert {world.repair for world in model.meters.worlds[3]} <= set(range(a + 10, a + 17))
    with pytest.raises(ModelError):
        model.meter_observe(open_lane, choices[0])


def test_two_lane_repair_lands_within_its_limit():
    model = metered_model(lanes=2)
    place = inject(model, START, 3, (10, 11), bank=1)
    a = place + 10
    assert failed(model.beat(a, [None, key(3, 0)])[1])
    for late in (a + 17, a + 30):
        assert color(model.beat(late, [None, key(3, 0)])[1]) == GREEN
        assert color(model.beat(late + 1, [key(3, 0), None])[0]) == GREEN
    assert model.meter_row(3) == MeterRow(3, 0, 0)
    assert len(model.meter_log()) == 1


def test_failed_lane_zero_passes_a_full_row_to_lane_one():
    model = metered_model(lanes=2)
    stage(model, peak=(0, 1000), commit=(0, 500))
    model.meter_apply(APPLIED)
    place = inject(model, START, 2, (1, 2), bank=0, row=MeterRow(3, 900, 900))
    first, second = model.beat(place + 10, [key(2, 100), key(2, 700)])
    assert failed(first)
    assert color(second) == YELLOW
    # the repair writes the full row, so whether lane 1's update survives it is open
    assert model.meters.rows(2) == {FULL_ROW, MeterRow(3, 700, 0)}
    with pytest.raises(ModelError):
        model.meter_row(2)
    later = model.beat(place + 60, [None, key(2, 400)], choices=True)[1]
    assert sorted(result.color for result in later) == [GREEN, RED]
    model.meter_observe(model.meter_outcomes[1][2], [result for result in later if result.color == GREEN][0])
    assert model.meter_row(2) == MeterRow(3, 400, 400)


def test_second_uncorrectable_read_while_a_repair_may_wait():
    model = metered_model(lanes=2)
    first = inject(model, START, 3, (10, 11), bank=1)
    inject(model, START + 1, 4, (10, 11), bank=1)
    model.beat(first + 10, [None, key(3, 0)])
    with pytest.raises(ModelError):
        model.beat(first + 14, [None, key(4, 0)])


def test_repair_takes_no_cycle_with_a_key():
    model = metered_model(lanes=2)
    place = inject(model, START, 3, (10, 11), bank=1)
    a = place + 10
    for cycle in range(a + 1, a + 17):
        if cycle != a + 9:
            model.meters.key_cycle(cycle)
    assert failed(model.beat(a, [None, key(3, 0)])[1])
    assert {world.repair for world in model.meters.worlds[3]} == {a + 9}


def test_sweep_may_rebase_a_lagging_row():
    model = metered_model(sweep=True)
    stage(model, peak=(64, 1000), commit=(64, 1000))
    model.meter_apply(APPLIED)
    b = START + 40
    peak, commit = model.meters.clocks.clocks(3, b - 40)
    lagging = MeterRow(3, (peak - (1 << 30) - 5000) % (1 << 32), (commit - (1 << 30) - 5000) % (1 << 32))
    model.meter_command(b, OP_WRITE, 1, lagging)
    number, outcomes = model.meter_command(b + 100, OP_READ, 1)
    assert outcomes == {(OKAY, lagging), (OKAY, FULL_ROW)}
    model.meters.observe(number, 1, (OKAY, FULL_ROW))
    assert model.meter_row(1) == FULL_ROW
    # exactly 2^30 behind, read back by forwarding before the clocks move on
    peak, commit = model.meters.clocks.clocks(3, b + 160)
    edge = MeterRow(3, (peak - (1 << 30)) % (1 << 32), (commit - (1 << 30)) % (1 << 32))
    model.meter_command(b + 200, OP_WRITE, 2, edge)
    assert model.meter_command(b + 204, OP_READ, 2)[1] == {(OKAY, edge)}
    assert color(model.result(key(2, 1000), b + 166)) == GREEN


def test_rebase_that_would_change_a_color_is_not_predicted():
    model = metered_model(sweep=True)
    # committed clock stopped, so the committed bucket keeps its debt
    stage(model, peak=(64, 1000), commit=(0, 1000))
    model.meter_apply(APPLIED)
    peak, commit = model.meters.clocks.clocks(3, START)
    row = MeterRow(3, (peak - (1 << 30) - 9) % (1 << 32), (commit + 900) % (1 << 32))
    model.meter_command(START + 40, OP_WRITE, 1, row)
    with pytest.raises(ModelError):
        model.result(key(1, 500), START + 100)


def test_speed_of_metered_beats():
    model = metered_model(lanes=2, classes=(3, 5))
    stage(model, 3)
    stage(model, 5, peak=(2, 9000), commit=(1, 3000))
    model.meter_apply(APPLIED)
    rng = random.Random("speed")
    beats = [[key(rng.randrange(1, 9), rng.randrange(1600)) for _ in range(2)] for _ in range(10_000)]
    start = time.monotonic()
    for index, lanes in enumerate(beats):
        model.beat(START + index, lanes)
    assert time.monotonic() - start < 10
    assert sum(model.color_counts().values()) == 20_000


def test_sweep_seen_rewriting_a_faulty_row():
    model = metered_model()
    stage(model, peak=(0, 1000), commit=(0, 1000))
    model.meter_apply(APPLIED)
    place = inject(model, START, 7, (3, 4), row=MeterRow(3, 900, 900))
    with pytest.raises(ModelError):
        model.meter_sweep_rewrote(8)
    model.set_meter_sweep(True, place + 100)
    model.meter_sweep_rewrote(7, place + 2000)
    model.set_meter_sweep(False, place + 2001)
    assert model.meter_row(7) == FULL_ROW
    assert color(model.result(key(7, 900), place + 2100)) == GREEN
