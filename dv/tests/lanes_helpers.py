import cocotb
from skmodel import regs

from env import coverage
from env.key_agent import LANE_EMPTY, LANE_KEY, LANE_MALFORMED, lane_pattern

BOTH = (LANE_KEY, LANE_KEY)
LANE0 = (LANE_KEY, LANE_EMPTY)
LANE1 = (LANE_EMPTY, LANE_KEY)
NONE = (LANE_EMPTY, LANE_EMPTY)
MIXED0 = (LANE_MALFORMED, LANE_KEY)
MIXED1 = (LANE_KEY, LANE_MALFORMED)



def kinds_mix(weights):
    """Beat kinds drawn from {kinds: weight}."""
    choices = list(weights)
    totals = [weights[kinds] for kinds in choices]
    return lambda rng: rng.choices(choices, weights=totals)[0]


def every_beat(scoreboard):
    """Accepted beats in acceptance order, the empty ones included."""
    return sorted(scoreboard.accepted + scoreboard.empty_beats, key=lambda accept: accept.cycle)


def beat_at(scoreboard, cycle):
    for accept in scoreboard.accepted + scoreboard.empty_beats:
        if accept.cycle == cycle:
            return accept
    return None


def sample_commit_patterns(scoreboard, points, form, lanes=2):
    """Samples sk.lanes.commit_point for the beat accepted at each commit point;
    returns the patterns seen."""
    seen = []
    for point in points:
        accept = beat_at(scoreboard, point)
        if accept is not None:
            pattern = lane_pattern(accept, lanes)
            coverage.sample_lanes_commit_point(form, pattern)
            seen.append(pattern)
    return seen


def lane_results(scoreboard, since=0):
    """Keys of beats accepted from ``since`` on, one for every lane that is not empty."""
    return [item for item in scoreboard.lane_accepts if item.cycle >= since]


async def check_lane_counters(test, control, since=0):
    """Counters 0 to 6 and 11 to 15 against the lanes of the accepted beats and
    the results the scoreboard checked since the last reset."""
    kinds = test.env.scoreboard.kinds
    wanted = {
        regs.COUNT_KEYS: len(lane_results(test.env.scoreboard, since)),
        regs.COUNT_RESULTS: kinds["results"],
        regs.COUNT_HITS: kinds["hit"],
        regs.COUNT_SPILL_HITS: kinds["spill_hit"],
        regs.COUNT_MISSES: kinds["miss"],
        regs.COUNT_UNCORRECTABLE: kinds["uncorrectable"],
        regs.COUNT_BAD_KEYS: kinds["bad_key"],
        regs.COUNT_ROUTE_HITS: kinds["route_hit"],
        regs.COUNT_ROUTE_MISSES: kinds["route_miss"],
        regs.COUNT_GREEN: kinds["green"],
        regs.COUNT_YELLOW: kinds["yellow"],
        regs.COUNT_RED: kinds["red"],
    }
    for index, value in wanted.items():
        actual = await control.counter(index)
        assert actual == value, f"COUNTER[{index}] is {actual}, expected {value}"


def err_fields(value):
    """(valid, scrub, lane, memory ID, row) of a CORR_LAST or UE_LOG word."""
    return (
        value >> 31 & 1,
        value >> 30 & 1,
        regs.ERR_LANE(value),
        value >> 16 & 0x7F,
        value & 0xFFFF,
    )


def inject_word(memory, two, lane):
    return regs.INJECT_LANE_WORD(memory, int(two), 1, lane)


class BeatTraffic:
    """Streams beats from ``make_beats(count)`` until stopped; each beat is a list
    of LANES lanes as ``pack_beat`` takes them."""

    def __init__(self, test, make_beats, chunk=8):
        self.test = test
        self.make_beats = make_beats
        self.chunk = chunk
        self.running = True
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self.run())
        return self

    async def run(self):
        while self.running:
            await self.test.send_beats(self.make_beats(self.chunk))

    async def stop(self):
        self.running = False
        await self.task


def lanes_of(kinds, draw, rng, malformed_keep):
    """One beat: each lane by its kind, keys from ``draw(lane)``."""
    lanes = []
    for lane, kind in enumerate(kinds):
        if kind == LANE_EMPTY:
            lanes.append(None)
        elif kind == LANE_MALFORMED:
            lanes.append((draw(lane), malformed_keep(rng)))
        else:
            lanes.append(draw(lane))
    return lanes
