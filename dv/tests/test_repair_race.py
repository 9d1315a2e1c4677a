import dataclasses
from collections import Counter

import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import build_tree, image_address
from skmodel.fields import TARGET_ACTION, row_bytes
from skmodel.geometry import MEMORY_ID_ACTION
from skmodel.walker import walk
from update_helpers import (
    NetworkMonitor,
    Pool,
    ResultLog,
    StreamWriter,
    check_every_latency,
    tree_hit_keys,
    wait_until,
    write_rows,
)

from env.axi_agents import OKAY
from env.base_test import SkBaseTest
from env.clocking import cycle_now, wait_cycles
from env.control import Control

RULE_SET = "acl-small-691"
ACTION_WORD_BITS = 36
BIT = 11
# region of the live tree, of the tree that retires it, and of the stream
LIVE, OTHER, STREAM = 0, 1, 2
STREAM_ROWS = 64
BURST_ROWS = 4
FIND_LIMIT = 10_000
AFTER_COMMIT = 1_500
FIRST_MARK, RETIRING_MARK, LAST_MARK = 0x101, 0x202, 0x303


def remarked(pairs, mark):
    return [(rule, dataclasses.replace(action, flow_mark=mark)) for rule, action in pairs]


@pyuvm.test()
class RepairRace(SkBaseTest):
    """A corrected key read of an action row queues a repair. Its region is retired,
    and the image row of the next version of that row lands between the repair's
    scrub read and its write-back, so the write-back must be dropped and keys of
    the next version must see the image row."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        await control.write(regs.SCRUB_CONTROL, 0)
        bounds = {region: control.region_bounds(0, region, 3) for region in (LIVE, OTHER, STREAM)}
        for region, item in bounds.items():
            await control.set_bounds(0, region, item)

        # one rule set in three versions that differ only in their flow marks
        pairs = rulegen.generate(RULE_SET, id_space=rules)
        first, retiring, last = (remarked(pairs, mark) for mark in (FIRST_MARK, RETIRING_MARK, LAST_MARK))
        live = build_tree(first, geometry.leaf_size, geometry, bounds[LIVE], region=LIVE, pipeline=0)
        keys = rulegen.hit_keys(pairs, 800, self.seed)
        reads = {}
        for key in keys:
            walked = walk(live, key, strict=False)
            if walked.hit:
                reads[key] = walked.action_read(geometry)[1:]
        row, word = Counter(reads.values()).most_common(1)[0][0]

        # the live tree, its hot action row written with one flipped bit
        others = [item for item in live.memory if item != (TARGET_ACTION, row)]
        await write_rows(self.env, live, others)
        await control.write(regs.INJECT_POS, ACTION_WORD_BITS * word + BIT)
        await control.write(regs.INJECT, MEMORY_ID_ACTION | 1 << 31)
        address = image_address(TARGET_ACTION, 0, LIVE, row)
        resp = await self.env.image.write(address, row_bytes(live.memory[(TARGET_ACTION, row)], 1))
        assert resp == OKAY, f"action row at {address:#012x} answered {resp}"
        assert not await control.read(regs.INJECT) >> 31, "injection still armed"
        self.reference.image_written(live)
        await control.arm(0, 0, live.descriptor)
        await control.commit_ok(0, 0b1)
        other = await control.load_tree(retiring, 0, OTHER, bounds[OTHER])
        await control.arm(0, 0, other.descriptor)

        # keys that never read the row keep every action read busy
        hits = set(tree_hit_keys(self.reference, list(reads), cycle_now()))
        racing = [key for key in keys if key in hits and reads[key] == (row, word)]
        quiet = [key for key in keys if key in hits and reads[key][0] != row]
        assert racing and len(quiet) > 100, f"{len(racing)} keys read row {row}, {len(quiet)} do not"
        pool = Pool(self.rng, quiet)
        traffic = self.start_traffic(pool.draw)
        monitor = NetworkMonitor(self.dut, [MEMORY_ID_ACTION]).start()
        results = ResultLog(self.env.scoreboard)

        # a stream into a third region holds the action memory's free cycles
        stream_first = bounds[STREAM].range(TARGET_ACTION)[0]
        stream = StreamWriter(self.env)
        stream.refill = lambda: [
            (
                image_address(TARGET_ACTION, 0, STREAM, stream_first + index),
                bytes(self.rng.getrandbits(8) for _ in range(16 * BURST_ROWS)),
            )
            for index in range(0, STREAM_ROWS, BURST_ROWS)
        ]
        stream.start()
        await wait_cycles(self.dut, 200)

        # keys read the row until its repair is sent, then the commit retires the region
        start = cycle_now()
        pool.keys = racing

        def repair_sent():
            return [
                cycle for cycle, memory, item in monitor.scrub_handshakes
                if cycle >= start and memory == MEMORY_ID_ACTION and item == row
            ]

        await wait_until(self.dut, repair_sent, FIND_LIMIT, f"no repair of action row {row}")
        repair = repair_sent()[0]
        pool.keys = quiet
        retire = await control.commit_ok(0, 0b1)
        await wait_until(
            self.dut,
            lambda: monitor.reports(MEMORY_ID_ACTION, "corrected", repair),
            FIND_LIMIT,
            f"the repair read of row {row} found no error",
        )
        found = monitor.reports(MEMORY_ID_ACTION, "corrected", repair)[0]

        # the next version's row jumps the stream while the write-back waits
        next_version = build_tree(last, geometry.leaf_size, geometry, bounds[LIVE], region=LIVE, pipeline=0)
        assert next_version.memory.keys() == live.memory.keys(), "the versions differ in layout"
        stream.urgent.append((address, row_bytes(next_version.memory[(TARGET_ACTION, row)], 1)))
        await wait_until(
            self.dut,
            lambda: monitor.reports(MEMORY_ID_ACTION, "freed", found),
            FIND_LIMIT,
            "the repair's scrub entry was never freed",
        )
        freed = monitor.reports(MEMORY_ID_ACTION, "freed", found)[0]
        await wait_cycles(self.dut, 100)
        responses = await stream.stop()
        assert all(resp == OKAY for _, resp in responses), "stream burst refused"

        sent = [command.cycle for command in monitor.images(MEMORY_ID_ACTION, found) if command.row == row]
        assert sent, f"the image row {row} never reached the bus"
        landed = monitor.reports(MEMORY_ID_ACTION, "landed", sent[0])[0]
        self.logger.info(
            f"row {row} word {word}: repair sent in cycle {repair}, region retired by the "
            f"commit answered in {retire.b_cycle}, error reported {found}, image row sent "
            f"{sent[0]} and landed {landed}, scrub entry freed {freed}"
        )
        assert landed <= freed, (
            f"the write-back's turn (freed in cycle {freed}) came before the image row "
            f"landed (cycle {landed}), so the race was not reached"
        )
        repairs = [command for command in monitor.scrubs(MEMORY_ID_ACTION, start) if command.row != row]
        assert not repairs, f"scrub commands to other action rows: {repairs[:3]}"

        # the rest of the next version, and keys that read the row again
        rest = [item for item in next_version.memory if item != (TARGET_ACTION, row)]
        await write_rows(self.env, next_version, rest)
        self.reference.image_written(next_version)
        await control.arm(0, 0, next_version.descriptor)
        record = await control.commit_ok(0, 0b1)
        pool.keys = racing + quiet[: len(racing)]
        await wait_cycles(self.dut, AFTER_COMMIT)
        await traffic.stop()
        await monitor.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)

        racing_set = set(racing)
        marked = [
            (expected, actual) for _, key, expected, actual in results.between(record.b_cycle + 1)
            if key in racing_set
        ]
        assert marked, f"no key read row {row} after the last commit"
        stale = [expected for expected, _ in marked if expected["flow_mark"] != LAST_MARK]
        assert not stale, f"the model gives {len(stale)} keys of row {row} another version"
        wrong = [actual for expected, actual in marked if actual != expected]
        assert not wrong, f"{len(wrong)} of {len(marked)} keys of row {row} saw other data: {wrong[0]}"
        assert await control.counter(regs.COUNT_CORRECTED) >= 1
        assert await control.counter(regs.COUNT_UNCORRECTABLE) == 0
