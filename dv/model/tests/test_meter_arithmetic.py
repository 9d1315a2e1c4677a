import pytest

from skmodel.meter import (
    FULL_ROW,
    GREEN,
    HALF,
    MODULUS,
    RATE_MAX,
    RED,
    YELLOW,
    Clock,
    MeterProfile,
    MeterRow,
    ZERO_PROFILE,
    apply_key,
    at_most,
    bucket,
    rate_register,
)

ONE_BYTE = 1 << 24
JUMBO = 9018
ETHERNET = 1518
CLOCK = 0x4000_0000


def flat(burst, red_drop=False):
    return MeterProfile(ONE_BYTE, ONE_BYTE, burst, burst, red_drop)


def back(value, amount):
    return (value - amount) % MODULUS


def ahead(value, amount):
    return (value + amount) % MODULUS


# frames longer than the burst (design review row 28)


def test_jumbo_frame_on_a_lagging_row_is_red():
    lagging = back(CLOCK, 100_000)
    row = MeterRow(3, lagging, lagging)
    # T <= V + B - n alone would pass it: V - 100,000 <= V - 7,500
    assert at_most(lagging, back(CLOCK, JUMBO - ETHERNET))
    assert apply_key(row, 3, JUMBO, CLOCK, CLOCK, flat(ETHERNET)) == (RED, row)


def test_frame_against_the_tokens_of_a_leading_row():
    leading = ahead(CLOCK, 500)
    row = MeterRow(3, leading, leading)
    # 1,518 - 500 = 1,018 tokens
    assert apply_key(row, 3, 1019, CLOCK, CLOCK, flat(ETHERNET)) == (RED, row)
    color, after = apply_key(row, 3, 1018, CLOCK, CLOCK, flat(ETHERNET))
    assert color == GREEN
    assert after == MeterRow(3, ahead(CLOCK, 1518), ahead(CLOCK, 1518))
    assert apply_key(row, 3, JUMBO, CLOCK, CLOCK, flat(JUMBO + 1))[0] == RED


def test_frame_of_exactly_the_burst_on_a_full_row():
    color, after = apply_key(MeterRow(2, CLOCK, CLOCK), 2, ETHERNET, CLOCK, CLOCK, flat(ETHERNET))
    assert (color, after) == (GREEN, MeterRow(2, ahead(CLOCK, ETHERNET), ahead(CLOCK, ETHERNET)))
    assert apply_key(after, 2, 1, CLOCK, CLOCK, flat(ETHERNET))[0] == RED


# frame length 0


def test_frame_of_length_zero():
    lagging = back(CLOCK, 77)
    color, after = apply_key(MeterRow(4, lagging, lagging), 4, 0, CLOCK, CLOCK, flat(ETHERNET))
    assert (color, after) == (GREEN, MeterRow(4, CLOCK, CLOCK))

    leading = ahead(CLOCK, ETHERNET)
    row = MeterRow(4, leading, leading)
    assert apply_key(row, 4, 0, CLOCK, CLOCK, flat(ETHERNET)) == (GREEN, row)


def test_profile_never_applied_passes_only_empty_frames():
    assert apply_key(FULL_ROW, 7, 0, 0, 0, ZERO_PROFILE) == (GREEN, MeterRow(7, 0, 0))
    assert apply_key(FULL_ROW, 7, 1, 0, 0, ZERO_PROFILE) == (RED, MeterRow(7, 0, 0))
    assert apply_key(MeterRow(7, 0, 0), 7, 64, 0, 0, ZERO_PROFILE)[0] == RED


# a 16 MiB burst far behind its clock


def test_full_16_mib_bucket_at_a_lag_of_2_to_the_30():
    burst = 1 << 24
    lagging = back(CLOCK, 1 << 30)
    color, after = apply_key(MeterRow(9, lagging, lagging), 9, 9000, CLOCK, CLOCK, flat(burst))
    assert (color, after) == (GREEN, MeterRow(9, ahead(CLOCK, 9000), ahead(CLOCK, 9000)))


def test_lagging_row_passes_where_requiring_both_halves_fails():
    burst = 1 << 24
    lag = (1 << 31) - (1 << 23)
    lagging = back(CLOCK, lag)
    # V + B - n - T = 2^31 + 2^23 - 9,000, past half the modulus
    assert not at_most(lagging, ahead(CLOCK, burst - 9000))
    assert apply_key(MeterRow(9, lagging, lagging), 9, 9000, CLOCK, CLOCK, flat(burst))[0] == GREEN


def test_row_past_half_the_modulus_reads_as_leading():
    # the hardware's compare, which a sweep keeps rows away from
    far = back(CLOCK, HALF)
    assert not at_most(far, CLOCK)
    assert apply_key(MeterRow(9, far, far), 9, 100, CLOCK, CLOCK, flat(1 << 24))[0] == RED


# class change (design review row 26)


def test_key_of_another_class_finds_the_row_full():
    clock3, clock5 = 1000, 5_000_000
    indebted = MeterRow(3, clock3 + 1400, clock3 + 1400)
    assert apply_key(indebted, 3, 1500, clock3, clock3, flat(ETHERNET))[0] == RED
    color, after = apply_key(indebted, 5, 1500, clock5, clock5 + 7, flat(ETHERNET))
    assert (color, after) == (GREEN, MeterRow(5, clock5 + 1500, clock5 + 7 + 1500))


def test_red_key_of_a_new_class_writes_its_class_at_its_clocks():
    color, after = apply_key(MeterRow(3, 17, 19), 6, 2000, 4000, 3000, flat(ETHERNET))
    assert (color, after) == (RED, MeterRow(6, 4000, 3000))


def test_class_zero_row_is_full_for_every_class():
    for rate_class in (1, 8, 15):
        color, after = apply_key(FULL_ROW, rate_class, 64, 123_456, 654_321, flat(64))
        assert (color, after) == (GREEN, MeterRow(rate_class, 123_456 + 64, 654_321 + 64))


# colors and the buckets they advance


def test_yellow_advances_the_peak_bucket_only():
    profile = MeterProfile(ONE_BYTE, ONE_BYTE, 2000, 1000)
    old_commit = back(CLOCK, 5)
    color, after = apply_key(MeterRow(2, back(CLOCK, 9), old_commit), 2, 1500, CLOCK, CLOCK, profile)
    assert (color, after) == (YELLOW, MeterRow(2, ahead(CLOCK, 1500), old_commit))


def test_red_changes_neither_bucket():
    profile = MeterProfile(ONE_BYTE, ONE_BYTE, 1000, 2000)
    row = MeterRow(2, ahead(CLOCK, 10), back(CLOCK, 10))
    assert apply_key(row, 2, 1500, CLOCK, CLOCK, profile) == (RED, row)


def test_compares_wrap_modulo_2_to_the_32():
    clock = MODULUS - 10
    row = MeterRow(1, 30, 30)
    # leading by 40 across the wrap, 60 tokens of 100 left
    assert apply_key(row, 1, 61, clock, clock, flat(100))[0] == RED
    assert apply_key(row, 1, 60, clock, clock, flat(100)) == (GREEN, MeterRow(1, 90, 90))
    assert bucket(MODULUS - 50, MODULUS - 100, 100, 10) == (True, MODULUS - 40)


def test_modulo_compare():
    assert at_most(5, 5)
    assert at_most(MODULUS - 1, 0)
    assert at_most(0, HALF - 1)
    assert not at_most(0, HALF)
    assert not at_most(1, 0)


# rates and clocks


def test_rate_register():
    assert rate_register(1e6) == 4934
    assert rate_register(400e9) == 1_973_790_118
    assert rate_register(1, clock_hz=1 << 22) == 1
    assert rate_register(8 * 425e6) == ONE_BYTE
    with pytest.raises(ValueError):
        rate_register(436e9)
    assert rate_register(435e9) <= RATE_MAX


def test_clocks_advance_per_acceptance_cycle_at_the_rate_in_force():
    clocks = Clock(10)
    assert clocks.clocks(4, 10) == (0, 0)
    profiles = [ZERO_PROFILE] * 16
    profiles[4] = MeterProfile(3 << 23, ONE_BYTE, 100, 100)
    clocks.apply(20, profiles)
    assert clocks.clocks(4, 20) == (0, 0)
    assert clocks.clocks(4, 21) == (1, 1)
    assert clocks.clocks(4, 24) == (6, 4)
    profiles[4] = MeterProfile(ONE_BYTE, 0, 100, 100)
    clocks.apply(30, profiles)
    assert clocks.clocks(4, 30) == (15, 10)
    assert clocks.clocks(4, 31) == (16, 10)
    assert clocks.profile(4, 29).peak_rate == 3 << 23
    assert clocks.profile(4, 30).peak_rate == ONE_BYTE
    assert clocks.clocks(5, 1000) == (0, 0)
    # a read returns the clock 36 cycles before its address handshake, zero before reset
    assert clocks.read(4, 66) == (15, 10)
    assert clocks.read(4, 45) == (0, 0)
    assert clocks.advance(4, 21, 31) == (15, 9)


def test_clock_wraps_with_its_56_bit_accumulator():
    clocks = Clock(0)
    profiles = [ZERO_PROFILE] * 16
    profiles[1] = MeterProfile(RATE_MAX, 0, 0, 0)
    clocks.apply(0, profiles)
    cycle = 40_000_000
    accumulator = RATE_MAX * cycle
    assert accumulator >> 56
    assert clocks.clocks(1, cycle)[0] == (accumulator % (1 << 56)) >> 24


def test_row_and_profile_widths():
    with pytest.raises(ValueError):
        MeterRow(16, 0, 0)
    with pytest.raises(ValueError):
        MeterRow(1, MODULUS, 0)
    with pytest.raises(ValueError):
        MeterProfile(peak_burst=1 << 25)
    with pytest.raises(ValueError):
        apply_key(FULL_ROW, 0, 64, 0, 0, ZERO_PROFILE)
    assert MeterRow(0xF, 1, 2).data(1) == 0xF | 1 << 4 | 2 << 36 | 1 << 68
