import pyuvm
from reset_helpers import reset_with_access
from skmodel import regs, rulegen
from skmodel.fields import RESET_ACTION_WORD, TARGET_CUT1, Action
from update_helpers import ResultLog

from env import coverage
from env.base_test import SkBaseTest, full_rate_faults
from env.clocking import cycle_now, wait_cycles
from env.control import Control
from env.result_agent import random_ready

RULE_SET = "acl-small-301"
SCRUB_INTERVAL = 1
# without keys a round takes one cycle for each memory, longer than this interval
IDLE_INTERVAL = 2
BEFORE_RESET = 1_000
AFTER_RESET = 500
POLL = 64

# registers that a reset returns to their specified values, with no write since
RESET_VALUES = {
    "ID": regs.ID_VALUE,
    "COMMIT_STATUS": 0,
    "FAIL_ACTION": RESET_ACTION_WORD,
    "SCRUB_CONTROL": 0,
    "SCRUB_PASSES": 0,
    "INJECT": 0,
    "INJECT_POS": 0,
    "CORR_LAST": 0,
    "UE_LOG_STATUS": 0,
    "STATS_STATUS": 0,
    "STATS_PACKETS": 0,
    "STATS_BYTES_LO": 0,
    "STATS_BYTES_HI": 0,
    "STATS_FLAGS": 0,
}


def scrub_word(enable, interval):
    return int(enable) | interval << 16


@pyuvm.test()
class ResetScrubStats(SkBaseTest):
    """Reset at the full admission rate with the scrubber running and hits counting,
    an access on every port in the first cycle after reset, then counters,
    statistics and the scrubber starting again from their reset state."""

    async def body(self):
        self.control = control = Control(self.env)
        await self.wait_init()
        self.pairs = rulegen.generate(RULE_SET, id_space=self.parameters["RULES"])
        self.bounds = control.region_bounds(0, 0, 2)
        self.log = ResultLog(self.env.scoreboard)
        await self.install()
        keys = rulegen.hit_keys(self.pairs, 600, f"{self.seed}/hit")
        keys += rulegen.random_keys(60, f"{self.seed}/random")

        # scrubber, statistics and every interrupt running in traffic
        await control.write(regs.INT_ENABLE, 0x1F)
        await control.fail_action(Action(verdict=0, flow_mark=0x1234))
        await control.write(regs.SCRUB_CONTROL, scrub_word(True, SCRUB_INTERVAL))
        traffic = self.start_traffic(lambda count: self.rng.choices(keys, k=count))
        await wait_cycles(self.dut, BEFORE_RESET)
        assert await control.read(regs.SCRUB_CONTROL) == scrub_word(True, SCRUB_INTERVAL)
        assert await control.counter(regs.COUNT_HITS) > 0, "no hit counted before the reset"

        # the second busiest rule shows its hits, and the busiest keeps them until the reset
        counters = self.reference.model.statistics.counters
        ranked = sorted(counters, key=lambda rule_id: (-counters[rule_id][0], rule_id))
        hot, second = ranked[:2]
        packets, octets, _, _ = await control.snapshot(second)
        assert packets and octets, f"rule {second} shows {packets} packets and {octets} bytes"
        cycles = self.env.keys.monitor.cycles
        faults = full_rate_faults(cycles, cycles[-1] - BEFORE_RESET // 2, cycles[-1])
        assert not faults, f"{len(faults)} windows without seven keys before the reset"

        # reset in mid-traffic, results queued behind back-pressure
        self.env.results.ready.pattern = random_ready(0.5, self.seed)
        await wait_cycles(self.dut, 40)
        traffic.running = False
        coverage.sample_reset_during("traffic")
        first = await reset_with_access(self)
        await self.check_reset_values()

        # the keys left in the last chunk count from reset on, and the hot rule is clear
        await traffic.task
        await self.drain()
        await self.check_counters(first)
        assert await control.snapshot(hot) == self.reference.model.statistics.snapshot(hot)
        assert await control.read(regs.STATS_STATUS) == 0b10

        # a whole scrub pass after reset, which starts again from the first round
        await self.install()
        enabled = await control.write(regs.SCRUB_CONTROL, scrub_word(True, IDLE_INTERVAL))
        depth = self.reference.geometry.depth(TARGET_CUT1)
        # the reads of a round go out one a cycle, so a round lasts at least
        # one cycle for each memory of the build
        memories = len(self.reference.geometry.all_memory_ids())
        spacing = max(IDLE_INTERVAL, memories)
        while True:
            passes = await control.read(regs.SCRUB_PASSES)
            if passes:
                break
            assert cycle_now() - enabled.b_cycle < 8 * depth * spacing, "no scrub pass"
            await wait_cycles(self.dut, POLL)
        elapsed = cycle_now() - enabled.b_cycle
        print(f"scrub_pass_cycles={elapsed} rows={depth} interval={IDLE_INTERVAL}", flush=True)
        assert passes == 1, f"SCRUB_PASSES {passes} after the first pass"
        assert elapsed >= (depth - 1) * spacing, (
            f"first pass after reset ended {elapsed} cycles after the enable, "
            f"{depth} rounds at least {spacing} cycles apart"
        )

        # traffic after reset against the model, statistics counted from zero
        await control.write(regs.SCRUB_CONTROL, scrub_word(True, SCRUB_INTERVAL))
        traffic = self.start_traffic(lambda count: self.rng.choices(keys, k=count))
        await wait_cycles(self.dut, AFTER_RESET)
        await traffic.stop()
        await self.drain()
        hot = self.hottest_rule()
        assert self.reference.model.statistics.counters[hot][0] > 0
        assert await control.snapshot(hot) == self.reference.model.statistics.snapshot(hot)
        await self.check_counters(first)
        for counter in (regs.COUNT_CORRECTED, regs.COUNT_UNCORRECTABLE, regs.COUNT_LOST_REPORTS):
            assert await control.counter(counter) == 0, f"counter {counter} with no error"
        after = [entry for entry in self.log.between(first) if entry[2]["hit"]]
        before = len(self.log.between(0, first))
        print(f"keys_before_reset={before} hits_after_reset={len(after)}", flush=True)
        assert after, "no key hit a rule after the reset"
        coverage.require_bins("sk.reset.during", ["traffic"], self.coverage_start)
        coverage.require_bins(
            "sk.reset.first_access",
            ["result", "image_write", "image_read", "csr_write", "csr_read"],
            self.coverage_start,
        )

    async def check_reset_values(self):
        control = self.control
        for name, value in RESET_VALUES.items():
            actual = await control.read(getattr(regs, name))
            assert actual == value, f"{name} {actual:#x} after reset, reset value {value:#x}"
        assert await control.read(regs.INT_STATUS) == 0, "INT_STATUS not clear after reset"
        for profile in range(self.parameters["PROFILES"]):
            actual = await control.read(regs.DEFAULT_ACTION(profile))
            assert actual == RESET_ACTION_WORD, f"DEFAULT_ACTION[{profile}] {actual:#x}"
        state, pending = await control.region_state(0, 0)
        assert (state, pending) == (0, 0), f"region 0 state {state}, {pending} rows pending"

    async def check_counters(self, first):
        """Every event counter holds the events seen at the ports since reset."""
        entries = self.log.between(first)
        hits = sum(1 for entry in entries if entry[2]["hit"])
        spill_hits = sum(1 for entry in entries if entry[2]["spill_hit"])
        errors = sum(1 for entry in entries if entry[2]["err_uncorrectable"])
        bad_keys = sum(1 for entry in entries if entry[2]["err_bad_key"])
        wanted = {
            regs.COUNT_KEYS: sum(1 for cycle in self.env.keys.monitor.cycles if cycle >= first),
            regs.COUNT_RESULTS: len(entries),
            regs.COUNT_HITS: hits,
            regs.COUNT_SPILL_HITS: spill_hits,
            regs.COUNT_MISSES: len(entries) - hits - errors - bad_keys,
            regs.COUNT_UNCORRECTABLE: errors,
            regs.COUNT_BAD_KEYS: bad_keys,
            regs.COUNT_IMAGE_ERRORS: 1,
            regs.COUNT_COMMIT_REFUSALS: 0,
        }
        for index, value in wanted.items():
            actual = await self.control.counter(index)
            assert actual == value, f"COUNTER[{index}] {actual} since reset, expected {value}"

    async def install(self):
        control = self.control
        await control.set_bounds(0, 0, self.bounds)
        image = await control.load_tree(self.pairs, 0, 0, self.bounds)
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)
        return image

    def hottest_rule(self):
        counters = self.reference.model.statistics.counters
        return max(counters, key=lambda rule_id: (counters[rule_id][0], rule_id))
