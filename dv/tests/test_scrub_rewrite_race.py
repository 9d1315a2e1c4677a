from collections import Counter

import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import build_tree, image_address
from skmodel.fields import TARGET_ACTION, TARGET_BEATS, TARGET_LEAF, row_bytes
from skmodel.geometry import MEMORY_ID_ACTION, MEMORY_ID_LEAF0, memory_id
from skmodel.walker import walk
from update_helpers import Pool, check_every_latency

from env.axi_agents import OKAY
from env.base_test import SkBaseTest
from env.clocking import cycle_now, wait_cycles
from env.control import Control

LIVE_SET = "acl-small-401"
NEW_SET = "fw-small-402"
ACTION_WORD_BITS = 36
BIT = 9
# cycles between the scrubber's find and the image row, one per race
DELAYS = (0, 4, 12)
FIND_LIMIT = 20_000
AFTER_COMMIT = 2_500


def hottest(counts, accept):
    candidates = [(count, item) for item, count in counts.items() if accept(item)]
    return max(candidates)[1] if candidates else None


@pyuvm.test()
class ScrubRewriteRace(SkBaseTest):
    """A row of a FREE region holds a single-bit error that the scrubber finds, and an
    image row lands on it around the scrubber's rewrite. The image row must stay."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        leaf_size = geometry.leaf_size
        rules = self.parameters["RULES"]
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
        live = rulegen.generate(LIVE_SET, id_space=rules)
        fresh = rulegen.generate(NEW_SET, id_space=rules)
        image = await control.load_tree(live, 0, 0, bounds[0])
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)

        # the new tree, and its hottest split, leaf and action rows
        new_image = build_tree(fresh, leaf_size, geometry, bounds[1], region=1, pipeline=0)
        keys = rulegen.hit_keys(fresh, 600, self.seed)
        reads = Counter()
        actions = Counter()
        paths = []
        for key in keys:
            walked = walk(new_image, key, strict=False)
            path = set(walked.reads)
            reads.update(path)
            if walked.hit:
                memory, row, word = walked.action_read(geometry)
                actions[(row, word)] += 1
                path.add((memory, row))
            paths.append(path)
        split = hottest(reads, lambda item: memory_id(0, 2) <= item[0] <= memory_id(0, 7))
        leaf = hottest(reads, lambda item: item[0] >= memory_id(0, MEMORY_ID_LEAF0))
        action = hottest(actions, lambda item: True)
        assert split and leaf and action, "the new image has no split, leaf or action on a key path"
        column = leaf[0] - memory_id(0, MEMORY_ID_LEAF0)
        races = [
            (split[0], split[1], (split[0] & 0xF, split[1]), BIT),
            (leaf[0], leaf[1], (TARGET_LEAF, leaf[1] * leaf_size + column), BIT),
            (MEMORY_ID_ACTION, action[0], (TARGET_ACTION, action[0]), ACTION_WORD_BITS * action[1]),
        ]
        await control.write_image(new_image)

        pool = Pool(self.rng, rulegen.hit_keys(live, 300, self.seed + 1))
        traffic = self.start_traffic(pool.draw)
        await control.write(regs.SCRUB_CONTROL, 1 | 1 << 16)

        # a zero row with one flipped bit, found by the scrubber, then the image row
        for (memory, row, item, bit), delay in zip(races, DELAYS):
            target, image_row = item
            beats = TARGET_BEATS[target]
            address = image_address(target, 0, 1, image_row)
            await control.write(regs.INJECT_POS, bit)
            await control.write(regs.INJECT, memory | 1 << 31)
            resp = await self.env.image.write(address, row_bytes(0, beats))
            assert resp == OKAY, f"zero row at {address:#012x} answered {resp}"
            assert not await control.read(regs.INJECT) >> 31, "injection still armed"
            start = cycle_now()
            while True:
                last = await control.read(regs.CORR_LAST)
                if last >> 31 and (last >> 16 & 0x7F, last & 0xFFFF) == (memory, row):
                    break
                assert cycle_now() - start < FIND_LIMIT, (
                    f"scrubber did not report memory {memory:#x} row {row}, CORR_LAST {last:#x}"
                )
            found = cycle_now()
            await wait_cycles(self.dut, delay)
            resp = await self.env.image.write(address, row_bytes(new_image.memory[item], beats))
            assert resp == OKAY, f"image row at {address:#012x} answered {resp}"
            self.logger.info(
                f"memory {memory:#x} row {row}: found by cycle {found}, image row at {cycle_now()}"
            )

        # commit and classify against the new rules
        await wait_cycles(self.dut, 400)
        await control.write(regs.SCRUB_CONTROL, 0)
        self.reference.image_written(new_image)
        await control.arm(0, 0, new_image.descriptor)
        await control.commit_ok(0, 0b1)
        marked = {(memory, row) for memory, row, _, _ in races}
        racing = [key for key, path in zip(keys, paths) if path & marked]
        assert racing, "no key reads a raced row"
        pool.keys = racing
        first = cycle_now()
        await wait_cycles(self.dut, AFTER_COMMIT)
        await traffic.stop()
        await self.drain()

        scoreboard = self.env.scoreboard
        check_every_latency(scoreboard)
        after = sum(1 for accept in scoreboard.accepted if accept.cycle > first + 40)
        assert after > 0, "no key checked against the new rules"
        assert await control.counter(regs.COUNT_CORRECTED) >= len(races)
        assert await control.counter(regs.COUNT_UNCORRECTABLE) == 0
        assert await control.read(regs.UE_LOG_STATUS) == 0, "UE_LOG holds entries"
