"""A plain byte token bucket of the two-rate three-color marker (RFC 2698),
color-blind, kept apart from the meter model to check it.

Token counts are exact fractions. Each cycle adds rate / 2^24 bytes to each
bucket, up to its burst, and both buckets start full.
"""

from __future__ import annotations

from fractions import Fraction

GREEN, YELLOW, RED = 0, 1, 2
RATE_ONE = 1 << 24


class TwoRateMarker:
    def __init__(self, peak_rate, commit_rate, peak_burst, commit_burst):
        self.peak_rate = Fraction(peak_rate, RATE_ONE)
        self.commit_rate = Fraction(commit_rate, RATE_ONE)
        self.peak_burst = peak_burst
        self.commit_burst = commit_burst
        self.peak_tokens = Fraction(peak_burst)
        self.commit_tokens = Fraction(commit_burst)

    def tick(self, cycles=1):
        self.peak_tokens = min(Fraction(self.peak_burst), self.peak_tokens + self.peak_rate * cycles)
        self.commit_tokens = min(
            Fraction(self.commit_burst), self.commit_tokens + self.commit_rate * cycles
        )

    def mark(self, size):
        if self.peak_tokens < size:
            return RED
        if self.commit_tokens < size:
            self.peak_tokens -= size
            return YELLOW
        self.peak_tokens -= size
        self.commit_tokens -= size
        return GREEN


def mark_stream(marker, arrivals):
    """Colors of frames given as (cycle, size) in cycle order, the marker
    ticking once per cycle from cycle 0."""
    colors = []
    now = 0
    for cycle, size in arrivals:
        marker.tick(cycle - now)
        now = cycle
        colors.append(marker.mark(size))
    return colors
