from collections import Counter

import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import build_tree, image_address
from skmodel.fields import ACTION_WORDS_PER_ROW, TARGET_ACTION, row_bytes
from skmodel.geometry import MEMORY_ID_ACTION, even_bounds
from skmodel.walker import walk
from update_helpers import (
    NetworkMonitor,
    Pool,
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

LIVE_SET = "acl-small-401"
NEW_SET = "fw-small-402"
ACTION_WORD_BITS = 36
BIT = 9
# the scrubber reaches the raced row in the first rounds
FIRST_ROWS = 6
STREAM_ROWS = 48
BURST_ROWS = 4
FIND_LIMIT = 20_000
# every key after the commit reads the raced row
AFTER_COMMIT = 300


@pyuvm.test()
class ScrubRewriteRace(SkBaseTest):
    """A row of the action memory in a FREE region holds a single-bit error that the
    scrubber finds while an image stream keeps the write-back waiting. The image row
    for that row lands after the scrub read and before the write-back's turn, so the
    write-back must be dropped and the image row must stay."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        live_bounds = even_bounds(geometry, 0, 1, 2)
        shadow_bounds = even_bounds(geometry, 0, 0, 2)
        await control.set_bounds(0, 0, live_bounds)
        await control.set_bounds(0, 1, shadow_bounds)
        live = rulegen.generate(LIVE_SET, id_space=rules)
        image = await control.load_tree(live, 0, 0, live_bounds)
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)

        # the new tree and its hottest action row among the first rows
        fresh = rulegen.generate(NEW_SET, id_space=rules)
        new_image = build_tree(fresh, geometry.leaf_size, geometry, shadow_bounds, region=1, pipeline=0)
        first = shadow_bounds.range(TARGET_ACTION)[0]
        keys = rulegen.hit_keys(fresh, 600, self.seed)
        rows = Counter()
        paths = []
        for key in keys:
            walked = walk(new_image, key, strict=False)
            action = walked.action_read(geometry) if walked.hit else None
            paths.append(action[1] if action else None)
            if action and action[1] < first + FIRST_ROWS:
                rows[action[1]] += 1
        assert rows, "no key reads one of the first action rows of the new image"
        row = rows.most_common(1)[0][0]
        word = next(
            word % ACTION_WORDS_PER_ROW
            for word in new_image.actions
            if word // ACTION_WORDS_PER_ROW == row
        )

        pool = Pool(
            self.rng,
            tree_hit_keys(self.reference, rulegen.hit_keys(live, 400, self.seed + 1), cycle_now()),
        )
        assert len(pool.keys) > 100, "too few live keys win a tree rule"
        monitor = NetworkMonitor(self.dut, [MEMORY_ID_ACTION]).start()

        # every row but the raced one, then a zero row with one flipped bit in its place
        await control.write(regs.SCRUB_CONTROL, 0)
        others = [item for item in new_image.memory if item != (TARGET_ACTION, row)]
        await write_rows(self.env, new_image, others)
        await control.write(regs.INJECT_POS, ACTION_WORD_BITS * word + BIT)
        await control.write(regs.INJECT, MEMORY_ID_ACTION | 1 << 31)
        address = image_address(TARGET_ACTION, 0, 1, row)
        resp = await self.env.image.write(address, row_bytes(0, 1))
        assert resp == OKAY, f"zero row at {address:#012x} answered {resp}"
        assert not await control.read(regs.INJECT) >> 31, "injection still armed"

        # the image rows of the action memory stream again under keys while the scrubber runs
        traffic = self.start_traffic(pool.draw)
        stream_rows = [
            candidate for candidate in range(first, first + STREAM_ROWS) if candidate != row
        ]
        stream = StreamWriter(self.env)
        stream.refill = lambda: [
            (
                image_address(TARGET_ACTION, 0, 1, stream_rows[index]),
                b"".join(
                    row_bytes(new_image.memory.get((TARGET_ACTION, item), 0), 1)
                    for item in stream_rows[index : index + BURST_ROWS]
                ),
            )
            for index in range(0, len(stream_rows) - BURST_ROWS + 1, BURST_ROWS)
            if stream_rows[index + BURST_ROWS - 1] - stream_rows[index] == BURST_ROWS - 1
        ]
        stream.start()
        await wait_cycles(self.dut, 100)
        start = cycle_now()
        await control.write(regs.SCRUB_CONTROL, 1 | 1 << 16)

        def read_sent():
            return [command for command in monitor.scrubs(MEMORY_ID_ACTION, start) if command.row == row]

        await wait_until(self.dut, read_sent, FIND_LIMIT, f"row {row} never sent to the scrubber")
        sent = read_sent()[0].cycle
        await wait_until(
            self.dut,
            lambda: monitor.reports(MEMORY_ID_ACTION, "corrected", sent),
            FIND_LIMIT,
            f"the scrub read of row {row} found no error",
        )
        found = monitor.reports(MEMORY_ID_ACTION, "corrected", sent)[0]

        # the image row jumps the queue while the write-back waits for its turn
        stream.urgent.append((address, row_bytes(new_image.memory[(TARGET_ACTION, row)], 1)))
        await wait_until(
            self.dut,
            lambda: monitor.reports(MEMORY_ID_ACTION, "freed", found),
            FIND_LIMIT,
            "the corrected row's scrub entry was never freed",
        )
        freed = monitor.reports(MEMORY_ID_ACTION, "freed", found)[0]
        await wait_cycles(self.dut, 200)
        await control.write(regs.SCRUB_CONTROL, 0)
        responses = await stream.stop()
        assert all(resp == OKAY for _, resp in responses), "stream burst refused"

        image_sent = [command.cycle for command in monitor.images(MEMORY_ID_ACTION, found) if command.row == row]
        assert image_sent, f"the image row {row} never reached the bus"
        landed = monitor.reports(MEMORY_ID_ACTION, "landed", image_sent[0])[0]
        self.logger.info(
            f"row {row}: scrub read sent in cycle {sent}, error reported {found}, image row "
            f"sent {image_sent[0]} and landed {landed}, scrub entry freed {freed}"
        )
        assert landed <= freed, (
            f"the write-back's turn (freed in cycle {freed}) came before the image row "
            f"landed (cycle {landed}), so the race was not reached"
        )

        # commit; a write-back that was not dropped would leave a zero action row
        self.reference.image_written(new_image)
        await control.arm(0, 0, new_image.descriptor)
        record = await control.commit_ok(0, 0b1)
        racing = [key for key, action_row in zip(keys, paths) if action_row == row]
        assert racing, "no key reads the raced row"
        pool.keys = racing
        await wait_cycles(self.dut, AFTER_COMMIT)
        await traffic.stop()
        await monitor.stop()
        await self.drain()

        scoreboard = self.env.scoreboard
        check_every_latency(scoreboard)
        after = sum(1 for accept in scoreboard.accepted if accept.cycle > record.b_cycle + 40)
        assert after > 0, "no key checked against the new rules"
        last = await control.read(regs.CORR_LAST)
        assert last >> 31 and (last >> 16 & 0x7F, last & 0xFFFF) == (MEMORY_ID_ACTION, row), (
            f"CORR_LAST {last:#x} does not name action row {row}"
        )
        assert await control.counter(regs.COUNT_CORRECTED) >= 1
        assert await control.counter(regs.COUNT_UNCORRECTABLE) == 0
        assert await control.read(regs.UE_LOG_STATUS) == 0, "UE_LOG holds entries"
