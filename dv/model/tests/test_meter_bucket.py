import random

import pytest

from skmodel import token_bucket
from skmodel.meter import FULL_ROW, PROFILES, ZERO_PROFILE, Clock, MeterProfile, apply_key
from skmodel.token_bucket import TwoRateMarker, mark_stream

ONE_BYTE = 1 << 24
RATE_CLASS = 6
STREAM = 3000


def random_profile(rng):
    """Whole bytes per cycle, so both clocks are exact in the fixed point."""
    return MeterProfile(
        peak_rate=rng.choice((0, 1, 2, 3, 7, 64, 127)) * ONE_BYTE,
        commit_rate=rng.choice((0, 1, 2, 5, 40)) * ONE_BYTE,
        peak_burst=rng.choice((0, 64, 1518, 3000, 9018, 20_000)),
        commit_burst=rng.choice((0, 64, 1518, 2500, 9018)),
    )


def random_stream(rng, count, busy):
    """(cycle, frame length) arrivals; gaps of zero are frames of one cycle."""
    cycle = rng.randrange(50)
    arrivals = []
    for _ in range(count):
        cycle += rng.choice((0, 0, 1, 1, 2, 3)) if busy else rng.randrange(400)
        size = rng.choice((0, 64, 64, 200, 576, 1500, 1518, 9000, rng.randrange(0x10000)))
        arrivals.append((cycle, size))
    return arrivals


def model_colors(profile, arrivals):
    clocks = Clock(0)
    profiles = [ZERO_PROFILE] * PROFILES
    profiles[RATE_CLASS] = profile
    clocks.apply(0, profiles)
    row = FULL_ROW
    colors = []
    for cycle, size in arrivals:
        peak, commit = clocks.clocks(RATE_CLASS, cycle)
        color, row = apply_key(row, RATE_CLASS, size, peak, commit, profile)
        colors.append(color)
    return colors


@pytest.mark.parametrize("seed", range(24))
def test_model_colors_match_the_token_bucket(seed):
    rng = random.Random(f"bucket/{seed}")
    profile = random_profile(rng)
    arrivals = random_stream(rng, STREAM, busy=seed % 2 == 0)
    marker = TwoRateMarker(profile.peak_rate, profile.commit_rate, profile.peak_burst, profile.commit_burst)
    expected = mark_stream(marker, arrivals)
    assert model_colors(profile, arrivals) == expected
    assert len(set(expected)) > 1 or profile.peak_burst == 0


def test_streams_reach_every_color():
    seen = set()
    for seed in range(24):
        rng = random.Random(f"bucket/{seed}")
        profile = random_profile(rng)
        arrivals = random_stream(rng, STREAM, busy=seed % 2 == 0)
        seen.update(model_colors(profile, arrivals))
    assert seen == {token_bucket.GREEN, token_bucket.YELLOW, token_bucket.RED}


def test_over_subscribed_stream_keeps_the_set_rates():
    # 1,000 bytes every 4 cycles against 100 B/cycle peak and 50 B/cycle committed
    profile = MeterProfile(100 * ONE_BYTE, 50 * ONE_BYTE, 2000, 2000)
    arrivals = [(4 * index, 1000) for index in range(4000)]
    colors = model_colors(profile, arrivals)
    cycles = arrivals[-1][0]
    green = sum(1000 for color in colors if color == token_bucket.GREEN)
    passed = sum(1000 for color in colors if color != token_bucket.RED)
    assert abs(green / cycles - 50) < 1
    assert abs(passed / cycles - 100) < 1


def test_token_bucket_marks():
    marker = TwoRateMarker(ONE_BYTE, ONE_BYTE // 2, 100, 50)
    assert marker.mark(60) == token_bucket.YELLOW
    assert marker.mark(41) == token_bucket.RED
    assert marker.mark(40) == token_bucket.GREEN
    assert marker.mark(1) == token_bucket.RED
    marker.tick(3)
    assert (marker.peak_tokens, marker.commit_tokens) == (3, 11.5)
    marker.tick(1000)
    assert (marker.peak_tokens, marker.commit_tokens) == (100, 50)
