import pyuvm
from skmodel import builder, regs, rulegen
from skmodel.fields import SPLIT_LEVELS, TARGET_SPLIT0, VERDICT_QUEUE, Action, Result
from skmodel.geometry import memory_id
from skmodel.walker import walk
from deep_helpers import hottest_row, reading_keys, write_injected
from route_update_helpers import RouteLog, Sideband, check_route_counters
from update_helpers import check_every_latency

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import cycle_now, wait_cycles
from env.control import Control

PROFILE = 0
TABLE = 0
ROUTES = 300
KEYS = 400
# fewer reads of a poisoned node than UE_LOG holds, so every report is kept
AFFECTED_KEYS = 6
UNAFFECTED_KEYS = 150
SINGLE_POSITION = (5,)
DOUBLE_POSITIONS = (5, 300)
FAIL_HOP = 0xFA11
DEFAULT_HOP = 0x0D0D
FAIL = Action(verdict=VERDICT_QUEUE, queue=17, flow_mark=0xFA11)


def inject_word(memory, two_bits):
    return memory | int(two_bits) << 16 | 1 << 31


@pyuvm.test()
class RouteEcc(SkBaseTest):
    """A single-bit error in a live split node of a route table changes no result;
    a double-bit error in one gives the keys whose walk reads it the fail action,
    the fail next hop and err_uncorrectable, logs each read and raises the
    interrupt."""

    async def body(self):
        self.control = control = Control(self.env)
        self.log = RouteLog(self.env.scoreboard)
        await self.wait_init()
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        last = self.parameters["TREES"] - 1
        bounds = [control.region_bounds(last, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await control.set_bounds(last, region, bounds[region])
        await control.write(regs.INT_ENABLE, regs.INT_UNCORRECTABLE)
        await control.fail_action(FAIL)
        await control.fail_next_hop(FAIL_HOP)
        await control.route_select(PROFILE, TABLE, None)
        await control.default_next_hop(PROFILE, DEFAULT_HOP)
        await control.commit_ok(PROFILE, 0, spill=True)

        # single-bit error in the split node that most keys read
        image, keys, place = self.table(geometry, bounds, 0, rules, "single")
        await write_injected(
            control, image, place[1:], inject_word(place[0], False), SINGLE_POSITION
        )
        await control.arm_route(TABLE, image.descriptor)
        await control.commit_route_ok(TABLE)
        readers = reading_keys(image, keys, (place[0], place[2]))
        assert readers, "no key reads the split node"
        await self.send_keys([(key, key.to_int()) for key in keys])
        await self.drain()
        check_every_latency(self.env.scoreboard)
        corrected = await control.counter(regs.COUNT_CORRECTED)
        assert corrected == 1, f"{corrected} corrected errors counted for one split node"
        held = await control.read(regs.CORR_LAST)
        assert held >> 31 and (held >> 16 & 0x7F, held & 0xFFFF) == (
            place[0],
            place[2],
        ), f"CORR_LAST {held:#x}, expected memory {place[0]:#x} row {place[2]}"
        assert await control.counter(regs.COUNT_UNCORRECTABLE) == 0
        assert await control.read(regs.UE_LOG_STATUS) == 0, "UE_LOG holds entries"
        assert self.env.scoreboard.kinds["uncorrectable"] == 0
        self.logger.info(f"{len(readers)} keys read the corrected split node")

        # double-bit error in a split node of the next table version
        image, keys, place = self.table(geometry, bounds, 1, rules, "double")
        memory, target, row = place
        await write_injected(
            control, image, (target, row), inject_word(memory, True), DOUBLE_POSITIONS
        )
        self.reference.model.mark_uncorrectable(memory, row, cycle_now())
        await control.arm_route(TABLE, image.descriptor)
        record = await control.commit_route_ok(TABLE)
        # only IPv4 keys walk the table, because the profile selects no IPv6 table
        candidates = keys + rulegen.random_keys(100, f"{self.seed}/random", PROFILE)
        poisoned = [key for key in reading_keys(image, candidates, (memory, row)) if key.ipv4]
        reached = set(poisoned)
        clean = [key for key in candidates if key not in reached]
        assert poisoned and clean, f"memory {memory:#x} row {row}: no key on one side"
        batch = poisoned[:AFFECTED_KEYS] + self.rng.sample(clean, UNAFFECTED_KEYS)
        self.rng.shuffle(batch)
        await wait_cycles(self.dut, 2)
        start = cycle_now()
        await self.send_keys([(key, key.to_int()) for key in batch])
        await self.drain()
        assert self.env.scoreboard.accepted[-len(batch)].cycle > record.b_cycle
        check_every_latency(self.env.scoreboard)

        failed = 0
        for cycle, key, tdata, tuser in self.log.between(start):
            result = Result.from_int(tdata)
            side = Sideband.from_int(tuser)
            if key in reached:
                assert (result.err_uncorrectable, result.hit, result.action) == (1, 0, FAIL), (
                    f"key accepted in cycle {cycle} read the poisoned node: {result}"
                )
                assert side == Sideband(FAIL_HOP, 0, 0, 0), (
                    f"key accepted in cycle {cycle} read the poisoned node: {side}"
                )
                failed += 1
            else:
                assert not result.err_uncorrectable, f"key accepted in cycle {cycle} failed"
        reads = len(poisoned[:AFFECTED_KEYS])
        assert failed == reads, f"{failed} results failed for {reads} keys that read the node"
        await self.check_log(memory, row, reads)
        hits, misses = await check_route_counters(control, self.log.entries)
        assert hits and misses, f"{hits} route hits and {misses} route misses, expected both"
        coverage.require_bins("sk.result.kind", ["err_uncorrectable"], self.coverage_start)
        coverage.require_bins("sk.route.walk", ["splits"], self.coverage_start)

    def table(self, geometry, bounds, region, rules, name):
        """A route table image, its keys and the (memory ID, target, row) of
        the split node that most keys read on the busiest split level."""
        entries = rulegen.route_set(
            f"{self.seed}/{name}", "ipv4", ROUTES, default_route=False, host_routes=True,
            id_space=rules, first_id=region * ROUTES,
        )
        last = geometry.trees - 1
        image = builder.build_route_table(entries, geometry, bounds[region], region)
        assert image.pipeline == last and not image.unplaced, "the route table did not fit"
        keys = rulegen.route_keys(entries, KEYS, f"{self.seed}/{name}", PROFILE, "ipv4")
        walks = [walk(image, key, strict=False) for key in keys]
        busiest = None
        for level in range(SPLIT_LEVELS):
            memory = memory_id(last, TARGET_SPLIT0 + level)
            readers = sum(
                1 for walked in walks if any(place[0] == memory for place in walked.reads)
            )
            if readers and (busiest is None or readers > busiest[0]):
                busiest = (readers, memory, TARGET_SPLIT0 + level)
        assert busiest is not None, "no key walks a split node of the route table"
        _, memory, target = busiest
        row = hottest_row(image, keys, memory)
        return image, keys, (memory, target, row)

    async def check_log(self, memory, row, reads):
        control = self.control
        counted = await control.counter(regs.COUNT_UNCORRECTABLE)
        expected = self.env.scoreboard.kinds["uncorrectable"]
        assert expected == reads, f"the model failed {expected} results, not {reads}"
        assert counted == reads, f"COUNTER[5] is {counted}, expected {reads}"
        status = await control.read(regs.INT_STATUS)
        assert status & regs.INT_UNCORRECTABLE, f"INT_STATUS {status:#x} without UNCORRECTABLE"
        assert self.dut.irq.value == 1, "interrupt low with UNCORRECTABLE set and enabled"
        held = await control.read(regs.UE_LOG_STATUS)
        assert held == reads, f"UE_LOG_STATUS {held:#x}, expected {reads} entries and no loss"
        for _ in range(reads):
            entry = await control.read(regs.UE_LOG)
            assert entry >> 31 and not entry >> 30 & 1, f"UE_LOG entry {entry:#x}"
            assert (entry >> 16 & 0x7F, entry & 0xFFFF) == (
                memory,
                row,
            ), f"UE_LOG entry {entry:#x}, expected memory {memory:#x} row {row}"
        assert await control.read(regs.UE_LOG) >> 31 == 0, "UE_LOG holds more entries"
        assert await control.counter(regs.COUNT_LOST_REPORTS) == 0, "error reports lost"
        await control.write(regs.INT_STATUS, regs.INT_UNCORRECTABLE)
        await wait_cycles(self.dut, 2)
        assert self.dut.irq.value == 0, "interrupt stays high after INT_STATUS was cleared"
