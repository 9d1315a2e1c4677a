from collections import Counter

import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import build_tree
from skmodel.fields import (
    TARGET_ACTION,
    TARGET_CUT0,
    TARGET_CUT1,
    TARGET_LEAF,
)
from skmodel.geometry import MEMORY_ID_ACTION, MEMORY_ID_LEAF0, memory_id
from skmodel.walker import walk
from update_helpers import check_every_latency, write_rows

from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

RULE_SET = "acl-small-1"
ACTION_WORD_BITS = 36
BIT = 3
TRAFFIC_CYCLES = 3_000


def inject_word(memory):
    return memory | 1 << 31


def hottest(counts, accept):
    candidates = [(count, item) for item, count in counts.items() if accept(item)]
    return max(candidates)[1] if candidates else None


@pyuvm.test()
class SingleBitEveryMemory(SkBaseTest):
    """A one-bit error in a live row of every memory kind is corrected on every key that
    reads it, counted, and named in CORR_LAST."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        leaf_size = geometry.leaf_size
        bounds = control.region_bounds(0, 0, 2)
        await control.set_bounds(0, 0, bounds)
        pairs = rulegen.generate(RULE_SET, id_space=self.parameters["RULES"])
        image = build_tree(pairs, leaf_size, geometry, bounds, region=0, pipeline=0)

        # rows that the keys read, from the walker
        keys = rulegen.hit_keys(pairs, 800, self.seed)
        reads = Counter()
        actions = Counter()
        paths = []
        for key in keys:
            walked = walk(image, key, strict=False)
            path = set(walked.reads)
            reads.update(path)
            if walked.hit:
                memory, row, word = walked.action_read(geometry)
                actions[(row, word)] += 1
                path.add((memory, row))
            paths.append(path)

        # one row of each memory kind: (memory ID, row, image key, bit)
        chosen = []
        for local in (TARGET_CUT0, TARGET_CUT1):
            row = hottest(reads, lambda item, local=local: item[0] == memory_id(0, local))
            if row is not None:
                chosen.append((row[0], row[1], (local, row[1]), BIT))
        split = hottest(reads, lambda item: memory_id(0, 2) <= item[0] <= memory_id(0, 7))
        leaf = hottest(reads, lambda item: item[0] >= memory_id(0, MEMORY_ID_LEAF0))
        action = hottest(actions, lambda item: True)
        assert split and leaf and action, "no split node, leaf or action on a key path"
        chosen.append((split[0], split[1], (split[0] & 0xF, split[1]), BIT))
        column = leaf[0] - memory_id(0, MEMORY_ID_LEAF0)
        chosen.append((leaf[0], leaf[1], (TARGET_LEAF, leaf[1] * leaf_size + column), BIT))
        bit = ACTION_WORD_BITS * action[1] + BIT
        chosen.append((MEMORY_ID_ACTION, action[0], (TARGET_ACTION, action[0]), bit))
        kinds = ", ".join(f"{memory:#x}:{row}" for memory, row, _, _ in chosen)
        self.logger.info(f"single-bit errors in {kinds}")

        # clean rows first, then each chosen row alone behind its injection
        targets = {item for _, _, item, _ in chosen}
        await write_rows(self.env, image, [item for item in image.memory if item not in targets])
        for memory, row, item, bit in chosen:
            await control.write(regs.INJECT_POS, bit)
            await control.write(regs.INJECT, inject_word(memory))
            await write_rows(self.env, image, [item])
            armed = await control.read(regs.INJECT)
            assert not armed >> 31, f"injection into memory {memory:#x} still armed after its row"
        self.reference.image_written(image)
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)

        # keys whose path holds one of the chosen rows
        marked = {(memory, row) for memory, row, _, _ in chosen}
        pool = [key for key, path in zip(keys, paths) if path & marked]
        assert pool, "no key reads a chosen row"
        traffic = self.start_traffic(lambda count: self.rng.choices(pool, k=count))
        await wait_cycles(self.dut, TRAFFIC_CYCLES)
        await traffic.stop()
        await self.drain()

        check_every_latency(self.env.scoreboard)
        corrected = await control.counter(regs.COUNT_CORRECTED)
        assert corrected >= len(chosen), f"{corrected} corrected errors for {len(chosen)} rows"
        last = await control.read(regs.CORR_LAST)
        named = (last >> 16 & 0x7F, last & 0xFFFF)
        assert last >> 31 and named in marked, f"CORR_LAST {last:#x} names no chosen row ({kinds})"
        assert await control.counter(regs.COUNT_UNCORRECTABLE) == 0
        assert await control.read(regs.UE_LOG_STATUS) == 0, "UE_LOG holds entries"
        self.logger.info(f"{corrected} corrected errors, CORR_LAST {last:#x}")
