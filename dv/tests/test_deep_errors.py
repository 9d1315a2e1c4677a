import pyuvm
from skmodel import regs, rulegen
from skmodel.fields import TARGET_CUT0, TARGET_CUT1, TARGET_SPLIT0, VERDICT_QUEUE, Action
from skmodel.geometry import memory_id
from deep_helpers import deep_tree, hottest_row, reading_keys, write_injected
from update_helpers import check_every_latency

from env import coverage
from env.base_test import SkBaseTest
from env.clocking import cycle_now, wait_cycles
from env.control import Control

SLOTS = 2
PROFILE = 0
HIT_KEYS = 400
# fewer reads of a poisoned word than UE_LOG holds, so every report is kept
AFFECTED_KEYS = 6
UNAFFECTED_KEYS = 150
SINGLE_POSITION = (3,)
CUT_POSITIONS = (5, 40)
SPLIT_POSITIONS = (5, 300)
ID_STRIDE = 64
SETTLE = 200
SPLIT5 = TARGET_SPLIT0 + 5


def inject_word(memory, two_bits):
    return memory | int(two_bits) << 16 | 1 << 31


@pyuvm.test()
class DeepErrors(SkBaseTest):
    """A single-bit error in a live cut-0 word, then double-bit errors in a cut-0 word,
    a cut-1 word and a split-5 node, each on the path of the keys of a deep tree."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        trees = self.parameters["TREES"]
        ids = iter(range(0, self.parameters["RULES"], ID_STRIDE))
        bounds = {}
        for pipeline in range(trees):
            for region in range(SLOTS):
                bounds[(pipeline, region)] = control.region_bounds(pipeline, region, SLOTS)
                await control.set_bounds(pipeline, region, bounds[(pipeline, region)])
        await control.write(regs.INT_ENABLE, regs.INT_UNCORRECTABLE)
        fail = Action(verdict=VERDICT_QUEUE, queue=21, flow_mark=0xFA11)
        await control.fail_action(fail)

        # deep IPv4 trees in every pipeline, the hot cut-0 word of pipeline 0 one bit off
        keys = {}
        images = {}
        for pipeline in range(trees):
            first = next(ids)
            pairs, image = deep_tree(
                f"deep-errors-{pipeline}", pipeline % 2 == 1, geometry, bounds[(pipeline, 0)],
                pipeline, 0, range(first, first + ID_STRIDE),
            )
            keys[pipeline] = rulegen.hit_keys(pairs, HIT_KEYS, f"{self.seed}/{pipeline}", PROFILE)
            images[pipeline] = image
        cut0 = memory_id(0, TARGET_CUT0)
        row = hottest_row(images[0], keys[0], cut0)
        await write_injected(
            control, images[0], (TARGET_CUT0, row), inject_word(cut0, False), SINGLE_POSITION
        )
        for pipeline in range(1, trees):
            await control.write_image(images[pipeline])
        for pipeline in range(trees):
            await control.arm(PROFILE, pipeline, images[pipeline].descriptor)
        await control.commit_ok(PROFILE, (1 << trees) - 1)

        affected = reading_keys(images[0], keys[0], (cut0, row))
        assert affected, "no key reads the cut-0 word"
        pool = [key for pipeline in range(trees) for key in keys[pipeline]]
        await self.send_keys([(key, key.to_int()) for key in pool])
        await self.drain()
        check_every_latency(self.env.scoreboard)
        corrected = await control.counter(regs.COUNT_CORRECTED)
        assert corrected == 1, f"{corrected} corrected errors counted for one cut-0 word"
        last = await control.read(regs.CORR_LAST)
        assert last >> 31 and (last >> 16 & 0x7F, last & 0xFFFF) == (
            cut0,
            row,
        ), f"CORR_LAST {last:#x}, expected memory {cut0:#x} row {row}"
        assert await control.counter(regs.COUNT_UNCORRECTABLE) == 0
        assert await control.read(regs.UE_LOG_STATUS) == 0, "UE_LOG holds entries"
        self.logger.info(f"{len(affected)} keys read the corrected cut-0 word, {corrected} counted")

        # double-bit errors, one live word at a time, each in a tree of a profile of its own
        cases = (
            (0, TARGET_CUT0, CUT_POSITIONS),
            (1, TARGET_CUT1, CUT_POSITIONS),
            (trees - 1, SPLIT5, SPLIT_POSITIONS),
        )
        others = [key for pipeline in range(trees) for key in keys[pipeline]]
        uncorrectable = 0
        for index, (pipeline, target, positions) in enumerate(cases):
            profile = PROFILE + 1 + index
            first = next(ids)
            pairs, image = deep_tree(
                f"deep-errors-{index}-{target}", index == 1, geometry, bounds[(pipeline, 1)],
                pipeline, 1, range(first, first + ID_STRIDE),
            )
            tree_keys = rulegen.hit_keys(pairs, HIT_KEYS, f"{self.seed}/case{index}", profile)
            memory = memory_id(pipeline, target)
            row = hottest_row(image, tree_keys, memory)
            await write_injected(
                control, image, (target, row), inject_word(memory, True), positions
            )
            self.reference.model.mark_uncorrectable(memory, row, cycle_now())
            await control.arm(profile, pipeline, image.descriptor)
            record = await control.commit_ok(profile, 1 << pipeline)

            # a few keys that read the word among many that do not
            poisoned = reading_keys(image, tree_keys, (memory, row))
            reached = set(poisoned)
            clean = [key for key in tree_keys if key not in reached] + others
            assert poisoned and clean, f"memory {memory:#x} row {row}: no key on one side"
            batch = poisoned[:AFFECTED_KEYS] + self.rng.sample(clean, UNAFFECTED_KEYS)
            self.rng.shuffle(batch)
            await wait_cycles(self.dut, 2)
            first_key = len(self.env.scoreboard.accepted)
            await self.send_keys([(key, key.to_int()) for key in batch])
            await self.drain()
            assert self.env.scoreboard.accepted[first_key].cycle > record.b_cycle
            reads = len(poisoned[:AFFECTED_KEYS])
            uncorrectable += reads
            await self.check_log(memory, row, reads, uncorrectable)
            self.logger.info(f"memory {memory:#x} row {row}: {reads} keys read the double-bit error")

        check_every_latency(self.env.scoreboard)
        assert await control.counter(regs.COUNT_LOST_REPORTS) == 0, "error reports lost"
        coverage.require_bins("sk.result.kind", ["err_uncorrectable", "hit"], self.coverage_start)

    async def check_log(self, memory, row, reads, uncorrectable):
        control = Control(self.env)
        counted = await control.counter(regs.COUNT_UNCORRECTABLE)
        expected = self.env.scoreboard.kinds["uncorrectable"]
        assert expected == uncorrectable, f"the model failed {expected} results, not {uncorrectable}"
        assert counted == uncorrectable, f"COUNTER[5] is {counted}, expected {uncorrectable}"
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
        await control.write(regs.INT_STATUS, regs.INT_UNCORRECTABLE)
        await wait_cycles(self.dut, 2)
        assert self.dut.irq.value == 0, "interrupt stays high after INT_STATUS was cleared"
