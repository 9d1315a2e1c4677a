import pyuvm
from cocotb.triggers import RisingEdge
from reset_helpers import reset_with_access
from skmodel import regs, rulegen
from skmodel.fields import VERDICT_DROP, VERDICT_QUEUE, Action, SpillEntry
from skmodel.refmodel import SPILL_ACTIVE, SPILL_DRAINING

from env import coverage
from env.axi_agents import OKAY
from env.base_test import SkBaseTest
from env.clocking import cycle_now, wait_cycles
from env.control import Control
from env.sampling import is_high

PROFILE = 0
IDLE_PROFILE = 1
BAD_PROFILE = 63
RULE_SETS = ("acl-small-211", "fw-small-212")
# part of each set, so that every install after a reset stays short
SET_RULES = 60
SPILL_ENTRY = 0
DEFAULT = Action(verdict=VERDICT_DROP, flow_mark=0x0D0D)
FAIL = Action(verdict=VERDICT_QUEUE, queue=9, flow_mark=0xFA11)
PATCH = Action(verdict=VERDICT_QUEUE, queue=3, mirror=1, flow_mark=0x5A5A)
RUN_IN = 100
IDLE_CYCLES = 50
KEYS_AFTER_RESET = 64
KEYS_CHECKED = 200
B_OFFSETS = (1, 2, 3, 4)
B_LIMIT = 16


@pyuvm.test()
class ResetOneCycle(SkBaseTest):
    """Resets of exactly one cycle: while idle, with keys in flight, and 1 to 4
    cycles after the B of a commit with keys of its profile running. After each,
    keys with nothing installed must get the reset actions, the counters and
    cleared registers must show nothing from before the reset, and the tree,
    default action, fail action and spill entry must work again once installed."""

    async def body(self):
        self.control = Control(self.env)
        await self.wait_init()
        rules = self.parameters["RULES"]
        self.sets = [rulegen.generate(name, id_space=rules)[:SET_RULES] for name in RULE_SETS]
        patched = self.sets[0][0][0]
        self.patch = SpillEntry(patched, PATCH)
        self.pool = (
            rulegen.hit_keys(self.sets[0], 200, f"{self.seed}/a", PROFILE)
            + rulegen.hit_keys(self.sets[1], 200, f"{self.seed}/b", PROFILE)
            + rulegen.hit_keys([patched], 60, f"{self.seed}/patch", PROFILE)
            + rulegen.miss_keys(self.sets[0], 60, f"{self.seed}/miss", PROFILE)
            + rulegen.random_keys(30, f"{self.seed}/idle", IDLE_PROFILE)
            + rulegen.random_keys(30, f"{self.seed}/bad", BAD_PROFILE)
        )

        # idle
        await self.install()
        await self.send_pool(KEYS_CHECKED)
        await self.drain()
        await wait_cycles(self.dut, IDLE_CYCLES)
        scoreboard = self.env.scoreboard
        assert not scoreboard.pending, f"{len(scoreboard.pending)} keys in flight before the idle reset"
        assert self.dut.res_tvalid.value == 0, "result offered before the idle reset"
        coverage.sample_reset_during("idle")
        first = await reset_with_access(self, cycles=1)
        self.logger.info(f"idle reset in cycle {first - 1}")
        await self.after_reset(first)

        # keys in flight
        traffic = self.start_traffic(self.draw)
        await wait_cycles(self.dut, RUN_IN)
        in_flight = len(scoreboard.pending)
        coverage.sample_reset_during("traffic")
        first = await reset_with_access(self, cycles=1)
        self.check_in_flight(in_flight, first)
        self.logger.info(f"reset in cycle {first - 1} with {in_flight} beats in flight")
        await traffic.stop()
        await self.after_reset(first)

        # a few cycles after a commit's B
        for offset in B_OFFSETS:
            traffic = self.start_traffic(self.draw)
            await wait_cycles(self.dut, RUN_IN)
            await self.control.arm(PROFILE, 0, self.images[1].descriptor)
            commit = self.env.csr.start_write(regs.COMMIT, regs.COMMIT_WORD(PROFILE, 0b1, 0))
            point = await self.edge_after_b(offset)
            in_flight = len(scoreboard.pending)
            first = await reset_with_access(self, cycles=1, at_edge=True)
            record = await commit
            assert record is not None and record.resp == OKAY, "commit before the reset not taken"
            assert record.b_cycle == point, f"commit B seen in cycle {point}, recorded {record.b_cycle}"
            assert first - 1 == point + offset, (
                f"reset in cycle {first - 1}, expected {offset} after the commit point {point}"
            )
            self.logger.info(f"reset {offset} cycles after the commit point {point}")
            self.check_in_flight(in_flight, first)
            await traffic.stop()
            await self.after_reset(first)

        coverage.require_bins("sk.reset.during", ["idle", "traffic"], self.coverage_start)
        coverage.require_bins(
            "sk.reset.first_access",
            ["key", "result", "image_write", "image_read", "csr_write", "csr_read"],
            self.coverage_start,
        )

    def draw(self, count):
        return self.rng.choices(self.pool, k=count)

    async def send_pool(self, count):
        await self.send_keys([(key, key.to_int()) for key in self.draw(count)])

    async def install(self):
        """What a reset clears: bounds and a tree in two regions, the default and
        fail actions and a spill entry. The tree of region 0 is committed with the
        spill entry, and that of region 1 waits for a commit."""
        control = self.control
        self.images = []
        for region in (0, 1):
            bounds = control.region_bounds(0, region, 2)
            await control.set_bounds(0, region, bounds)
            self.images.append(await control.load_tree(self.sets[region], 0, region, bounds))
        await control.default_action(PROFILE, DEFAULT)
        await control.fail_action(FAIL)
        await control.burst_writes(control.spill_writes(SPILL_ENTRY, PROFILE, self.patch))
        await control.arm(PROFILE, 0, self.images[0].descriptor)
        await control.commit_ok(PROFILE, 0b1, spill=True)

    async def edge_after_b(self, offset):
        """Waits for the commit's B, then for the edge after which reset must go low
        so that it is sampled low ``offset`` cycles after the commit point."""
        edge = RisingEdge(self.dut.clk)
        bvalid = self.dut.s_csr_bvalid
        start = cycle_now()
        while True:
            await edge
            if is_high(bvalid):
                break
            assert cycle_now() - start < B_LIMIT, "no B for the commit"
        point = cycle_now()
        for _ in range(offset - 1):
            await edge
        return point

    def check_in_flight(self, in_flight, first):
        before = [cycle for cycle in self.env.keys.monitor.cycles if cycle < first]
        assert in_flight, "no key in flight at the reset"
        # slot 7 can leave one more cycle without a key
        assert before[-1] >= first - 3, (
            f"last key before the reset in cycle {before[-1]}, the reset in cycle {first - 1}"
        )

    async def after_reset(self, first):
        # reset state, nothing loaded
        scoreboard = self.env.scoreboard
        await self.send_pool(KEYS_AFTER_RESET)
        await self.drain()
        await self.check_counters(first)
        await self.check_cleared()

        # loaded again
        await self.install()
        checked = scoreboard.checked
        hits = scoreboard.kinds["hit"]
        spill_hits = scoreboard.kinds["spill_hit"]
        await self.send_pool(KEYS_CHECKED)
        await self.drain()
        assert scoreboard.checked - checked >= KEYS_CHECKED, "keys after the reset were not all checked"
        assert scoreboard.kinds["hit"] > hits, "no tree hit after the reset"
        assert scoreboard.kinds["spill_hit"] > spill_hits, "no spill hit after the reset"

    async def check_counters(self, first):
        """The event counters count only keys accepted since the reset."""
        items = [item for item in self.env.scoreboard.lane_accepts if item.cycle >= first]
        results = [item.expected for item in items]
        wanted = {
            regs.COUNT_KEYS: len(items),
            regs.COUNT_RESULTS: len(items),
            regs.COUNT_HITS: sum(result["hit"] for result in results),
            regs.COUNT_SPILL_HITS: sum(result["spill_hit"] for result in results),
            regs.COUNT_BAD_KEYS: sum(result["err_bad_key"] for result in results),
            regs.COUNT_MISSES: sum(
                not (result["hit"] or result["err_bad_key"] or result["err_uncorrectable"])
                for result in results
            ),
        }
        for index, value in wanted.items():
            actual = await self.control.counter(index)
            assert actual == value, f"COUNTER[{index}] is {actual} after the reset, expected {value}"

    async def check_cleared(self):
        """Regions, bounds, the spill entry and the actions as the model holds them."""
        control = self.control
        reference = self.reference
        model = reference.model
        cycle = cycle_now()
        for region in (0, 1):
            state, pending = await control.region_state(0, region)
            expected = reference.region_state(0, region, cycle)
            assert (state, pending) == (expected, 0), (
                f"region {region} in state {state} with {pending} rows pending after the reset"
            )
            bounds = await control.read(regs.REGION_BOUNDS)
            low, high = reference.bounds.get((region, 0, 0), (1, 0))
            assert bounds == regs.REGION_BOUNDS_WORD(low, high), (
                f"region {region} cut-0 bounds {bounds:#x} after the reset"
            )
        bank = model.spill_bank
        state = bank.state(SPILL_ENTRY, cycle)
        expected = (
            int(bank.shadow[SPILL_ENTRY])
            | int(state == SPILL_ACTIVE) << 1
            | int(state == SPILL_DRAINING) << 2
            | bank.owner[SPILL_ENTRY] << 8
        )
        await control.write(regs.SPILL_SELECT, SPILL_ENTRY)
        value = await control.read(regs.SPILL_STATE)
        assert value == expected, f"SPILL_STATE {value:#x} after the reset, expected {expected:#x}"
        value = await control.read(regs.DEFAULT_ACTION(PROFILE))
        expected = model.staged_default[PROFILE].to_int()
        assert value == expected, f"DEFAULT_ACTION {value:#x} after the reset, expected {expected:#x}"
        value = await control.read(regs.FAIL_ACTION)
        expected = model.fail_actions[-1][1].to_int()
        assert value == expected, f"FAIL_ACTION {value:#x} after the reset, expected {expected:#x}"
