from collections import Counter

import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import build_tree, image_address
from skmodel.fields import TARGET_BEATS, TARGET_LEAF, row_bytes
from skmodel.geometry import MEMORY_ID_LEAF0, memory_id
from skmodel.walker import walk
from update_helpers import NetworkMonitor, Pool, check_every_latency, write_bursts, write_rows

from env.axi_agents import OKAY
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

PROFILE = 0
LIVE_SETS = ("acl-small-661", "fw-small-662")
NEW_SETS = ("fw-small-663", "acl-small-664")
BIT = 7
SECOND_BIT = 200
OUTSTANDING = 4
# most keys after the commit read a marked row
AFTER_COMMIT = 600


def hottest(counts, accept):
    candidates = [(count, item) for item, count in counts.items() if accept(item)]
    return max(candidates)[1] if candidates else None


@pyuvm.test()
class InjectTraffic(SkBaseTest):
    """Injection marks go out with the next image row to the chosen memory while image
    rows to the other memories of both pipelines stream around it: exactly that row
    takes the flip, a single bit is corrected on every key that reads it, and two bits
    give the fail action and a log entry for that row alone."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        bounds = {}
        for pipeline in (0, 1):
            for region in (0, 1):
                bounds[(pipeline, region)] = control.region_bounds(pipeline, region, 2)
                await control.set_bounds(pipeline, region, bounds[(pipeline, region)])
        for pipeline, name in enumerate(LIVE_SETS):
            pairs = rulegen.generate(name, id_space=rules // 2)
            pairs = [(rule.replace(rule_id=rule.rule_id + pipeline * rules // 2), action) for rule, action in pairs]
            image = await control.load_tree(pairs, pipeline, 0, bounds[(pipeline, 0)])
            await control.arm(PROFILE, pipeline, image.descriptor)
        await control.commit_ok(PROFILE, 0b11)

        # new trees, one per pipeline, with distinct rule IDs
        images = []
        keys = []
        for pipeline, name in enumerate(NEW_SETS):
            pairs = rulegen.generate(name, id_space=rules // 2)
            pairs = [(rule.replace(rule_id=rule.rule_id + pipeline * rules // 2), action) for rule, action in pairs]
            images.append(
                build_tree(pairs, geometry.leaf_size, geometry, bounds[(pipeline, 1)], region=1, pipeline=pipeline)
            )
            keys += rulegen.hit_keys(pairs, 400, f"{self.seed}/{pipeline}", PROFILE)
        reads = Counter()
        paths = []
        for key in keys:
            path = set()
            for image in images:
                path |= set(walk(image, key, strict=False).reads)
            reads.update(path)
            paths.append(path)

        # a double flip in pipeline 0, a single flip in pipeline 1's hottest split node
        # on another level: a key reading both on one level would have its corrected
        # report lost to the uncorrectable one in every cycle
        double = hottest(reads, lambda item: memory_id(0, 1) <= item[0] <= memory_id(0, 7))
        single = hottest(
            reads,
            lambda item: memory_id(1, 2) <= item[0] <= memory_id(1, 7)
            and double is not None
            and item[0] % 16 != double[0] % 16,
        )
        assert single and double, "no split or cut-1 row on a key path"
        chosen = [(single, False, BIT, BIT), (double, True, BIT, SECOND_BIT)]

        pool = Pool(self.rng, keys)
        traffic = self.start_traffic(pool.draw)
        monitor = NetworkMonitor(self.dut, []).start()
        await wait_cycles(self.dut, 100)

        # each marked row sits among bursts to the other memories of both pipelines
        written = set()
        for (memory, row), two, pos0, pos1 in chosen:
            pipeline, local = divmod(memory, 16)
            target = local if local < MEMORY_ID_LEAF0 else TARGET_LEAF
            others = []
            for image in images:
                for item, data in sorted(image.memory.items()):
                    item_memory = memory_id(image.pipeline, min(item[0], MEMORY_ID_LEAF0))
                    if item[0] == target and image.pipeline == pipeline:
                        continue
                    if (image.pipeline, item) in written or item_memory == memory:
                        continue
                    others.append((image, item, data))
            self.rng.shuffle(others)
            others = others[:24]
            writes = [
                (image_address(item[0], image.pipeline, 1, item[1]), row_bytes(data, TARGET_BEATS[item[0]]))
                for image, item, data in others
            ]
            marked = images[pipeline]
            writes.insert(
                len(writes) // 2,
                (
                    image_address(target, pipeline, 1, row),
                    row_bytes(marked.memory[(target, row)], TARGET_BEATS[target]),
                ),
            )
            await control.write(regs.INJECT_POS, pos0 | pos1 << 16)
            armed = await control.write(regs.INJECT, memory | int(two) << 16 | 1 << 31)
            taken_before = len(monitor.inj_taken)
            responses = await write_bursts(self.env, writes, OUTSTANDING)
            assert all(resp == OKAY for resp in responses), f"bursts answered {responses}"
            assert not await control.read(regs.INJECT) >> 31, f"injection into {memory:#x} still armed"
            for image, item, _ in others:
                written.add((image.pipeline, item))
            written.add((pipeline, (target, row)))

            # the marks rode on exactly one command: the first image row to the memory
            marked_commands = [command for command in monitor.commands if command.cycle > armed.b_cycle and command.inj]
            first = next(
                command for command in monitor.commands
                if command.cycle > armed.b_cycle and not command.scrub and command.memory == memory
            )
            assert len(marked_commands) == 1, f"marks on {len(marked_commands)} commands: {marked_commands}"
            command = marked_commands[0]
            assert command is first and command.row == row, (
                f"marks went to memory {command.memory:#x} row {command.row}, expected the first "
                f"row to {memory:#x}, row {row}"
            )
            assert (command.two, command.pos0) == (two, pos0) and (not two or command.pos1 == pos1)
            taken = monitor.inj_taken[taken_before:]
            assert taken == [command.cycle - 1], f"inj_taken in cycles {taken}, command in {command.cycle}"
            others_to_memory = [
                other for other in monitor.commands
                if other.cycle > armed.b_cycle and not other.scrub and other.memory != memory
            ]
            assert others_to_memory, "no image row to another memory while the injection was armed"

        # the rest of both trees while no key runs, then the commit
        await traffic.stop()
        for image in images:
            rest = [item for item in image.memory if (image.pipeline, item) not in written]
            await write_rows(self.env, image, rest)
            self.reference.image_written(image)
            await control.arm(PROFILE, image.pipeline, image.descriptor)
        traffic = self.start_traffic(pool.draw)
        record = await control.commit_ok(PROFILE, 0b11)
        self.reference.model.mark_uncorrectable(double[0], double[1], record.b_cycle)
        marked_rows = {single, double}
        pool.keys = [key for key, path in zip(keys, paths) if path & marked_rows] + keys[:100]
        await wait_cycles(self.dut, AFTER_COMMIT)
        await traffic.stop()
        await monitor.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)

        assert not [command for command in monitor.commands if command.inj and command.cycle > record.b_cycle]
        last = await control.read(regs.CORR_LAST)
        assert last >> 31 and (last >> 16 & 0x7F, last & 0xFFFF) == single, (
            f"CORR_LAST {last:#x}, expected memory {single[0]:#x} row {single[1]}"
        )
        assert await control.counter(regs.COUNT_CORRECTED) >= 1
        assert await control.counter(regs.COUNT_UNCORRECTABLE) > 0, "no result with the fail action"
        entries = []
        while True:
            entry = await control.read(regs.UE_LOG)
            if not entry >> 31:
                break
            entries.append(entry)
        assert entries, "no uncorrectable error logged"
        wrong = [entry for entry in entries if (entry >> 16 & 0x7F, entry & 0xFFFF) != double]
        assert not wrong, f"UE_LOG entries name other rows: {[hex(entry) for entry in wrong]}"
