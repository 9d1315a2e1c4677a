"""Meter rows, profiles and clocks, and the update of a row by one key, in
the integers of the Meter arithmetic section."""

from __future__ import annotations

import bisect
from dataclasses import dataclass
from fractions import Fraction
from math import floor

from .errors import ModelError

METER_W = 32
FRACTION_BITS = 24
MODULUS = 1 << METER_W
HALF = 1 << (METER_W - 1)
ACCUMULATOR_MODULUS = 1 << (METER_W + FRACTION_BITS)
CLASS_BITS = 4
PROFILES = 1 << CLASS_BITS
RATE_MAX = (1 << 31) - 1
BURST_MAX = (1 << 25) - 1
FRAME_MAX = 0xFFFF
REBASE_LAG = 1 << 30
CLOCK_READ_DELAY = 36
CORE_CLOCK_HZ = 425e6

GREEN, YELLOW, RED = 0, 1, 2
COLOR_NAMES = ("green", "yellow", "red")


@dataclass(frozen=True)
class MeterRow:
    """One meter as the host reads and writes it: the class that last wrote
    it and the peak and committed finish values in bytes."""

    rate_class: int = 0
    peak_finish: int = 0
    commit_finish: int = 0

    def __post_init__(self):
        if not 0 <= self.rate_class < PROFILES:
            raise ValueError(f"rate class {self.rate_class} does not fit {CLASS_BITS} bits")
        for name in ("peak_finish", "commit_finish"):
            if not 0 <= getattr(self, name) < MODULUS:
                raise ValueError(f"{name} {getattr(self, name):#x} does not fit {METER_W} bits")

    def data(self, tag=0):
        """Data bits of a bank row: class, T^P, T^C and, with two lanes, the tag."""
        return self.rate_class | self.peak_finish << 4 | self.commit_finish << 36 | tag << 68


FULL_ROW = MeterRow()


@dataclass(frozen=True)
class MeterProfile:
    peak_rate: int = 0
    commit_rate: int = 0
    peak_burst: int = 0
    commit_burst: int = 0
    red_drop: bool = False

    def __post_init__(self):
        for name in ("peak_rate", "commit_rate"):
            if not 0 <= getattr(self, name) <= RATE_MAX:
                raise ValueError(f"{name} {getattr(self, name)} is out of range")
        for name in ("peak_burst", "commit_burst"):
            if not 0 <= getattr(self, name) <= BURST_MAX:
                raise ValueError(f"{name} {getattr(self, name)} is out of range")


ZERO_PROFILE = MeterProfile()


def rate_register(bits_per_second, clock_hz=CORE_CLOCK_HZ):
    """RATE = round(bps * 2^24 / (8 f)), with halves rounded up."""
    value = Fraction(bits_per_second) * (1 << FRACTION_BITS) / (8 * Fraction(clock_hz))
    rate = floor(value + Fraction(1, 2))
    if not 0 <= rate <= RATE_MAX:
        raise ValueError(f"{bits_per_second} b/s gives rate {rate}, past the rate field")
    return rate


def at_most(x, y):
    """x <= y modulo 2^W."""
    return (y - x) % MODULUS < HALF


def bucket(finish, clock, burst, length):
    """(passes, finish if it passes) of one bucket."""
    if at_most(finish, clock):
        return length <= burst, (clock + length) % MODULUS
    return at_most(finish, (clock + burst - length) % MODULUS), (finish + length) % MODULUS


def apply_key(row, rate_class, frame_length, peak_clock, commit_clock, profile):
    """(color, new row) of a key of ``rate_class`` applied to ``row``."""
    if not 1 <= rate_class < PROFILES:
        raise ValueError(f"rate class {rate_class} is not metered")
    if not 0 <= frame_length <= FRAME_MAX:
        raise ValueError(f"frame length {frame_length} does not fit 16 bits")
    peak_finish, commit_finish = row.peak_finish, row.commit_finish
    if row.rate_class != rate_class:
        peak_finish, commit_finish = peak_clock, commit_clock

    peak_pass, peak_next = bucket(peak_finish, peak_clock, profile.peak_burst, frame_length)
    if not peak_pass:
        return RED, MeterRow(rate_class, peak_finish, commit_finish)
    commit_pass, commit_next = bucket(commit_finish, commit_clock, profile.commit_burst, frame_length)
    if commit_pass:
        return GREEN, MeterRow(rate_class, peak_next, commit_next)
    return YELLOW, MeterRow(rate_class, peak_next, commit_finish)


def signed_lag(clock, finish):
    """How far ``finish`` lags ``clock``, from -2^(W-1) (leading) to 2^(W-1) - 1."""
    return (clock - finish + HALF) % MODULUS - HALF


class Clock:
    """The profiles in force and both clocks of every profile, per acceptance
    cycle. Accumulators are kept unbounded, so that the bytes a clock advanced
    between two cycles can be read off; a clock's value is taken modulo 2^56."""

    def __init__(self, origin):
        self.cycles = [origin]
        self.settings = [(ZERO_PROFILE,) * PROFILES]
        self.peak = [(0,) * PROFILES]
        self.commit = [(0,) * PROFILES]

    def apply(self, cycle, profiles):
        """Profiles (index 1 to 15) current for keys accepted in ``cycle`` and later."""
        profiles = tuple(profiles)
        if len(profiles) != PROFILES:
            raise ValueError(f"{len(profiles)} profiles given, expected {PROFILES}")
        last = self.cycles[-1]
        if cycle < last:
            raise ModelError(f"meter profiles applied in cycle {cycle}, before the last apply in {last}")
        elapsed = cycle - last
        settings = self.settings[-1]
        peak = tuple(start + setting.peak_rate * elapsed for start, setting in zip(self.peak[-1], settings))
        commit = tuple(
            start + setting.commit_rate * elapsed for start, setting in zip(self.commit[-1], settings)
        )
        if cycle == last:
            self.cycles.pop()
            self.settings.pop()
            self.peak.pop()
            self.commit.pop()
        self.cycles.append(cycle)
        self.settings.append(profiles)
        self.peak.append(peak)
        self.commit.append(commit)

    def _segment(self, cycle):
        index = bisect.bisect_right(self.cycles, cycle) - 1
        if index < 0:
            raise ModelError(f"cycle {cycle} is before the meters' reset in {self.cycles[0]}")
        return index

    def profile(self, rate_class, cycle):
        return self.settings[self._segment(cycle)][rate_class]

    def accumulators(self, rate_class, cycle):
        """Unbounded (peak, committed) accumulators of a profile in ``cycle``."""
        index = self._segment(cycle)
        setting = self.settings[index][rate_class]
        elapsed = cycle - self.cycles[index]
        return (
            self.peak[index][rate_class] + setting.peak_rate * elapsed,
            self.commit[index][rate_class] + setting.commit_rate * elapsed,
        )

    def clocks(self, rate_class, cycle):
        """(V^P, V^C) for keys accepted in ``cycle``."""
        peak, commit = self.accumulators(rate_class, cycle)
        return (
            (peak % ACCUMULATOR_MODULUS) >> FRACTION_BITS,
            (commit % ACCUMULATOR_MODULUS) >> FRACTION_BITS,
        )

    def advance(self, rate_class, first, last):
        """Bytes that each clock of a profile advanced from ``first`` to ``last``."""
        start = self.accumulators(rate_class, first)
        end = self.accumulators(rate_class, last)
        return tuple((b >> FRACTION_BITS) - (a >> FRACTION_BITS) for a, b in zip(start, end))

    def read(self, rate_class, cycle):
        """What a clock read with its address handshake in ``cycle`` returns."""
        sampled = cycle - CLOCK_READ_DELAY
        if sampled < self.cycles[0]:
            return 0, 0
        return self.clocks(rate_class, sampled)
