import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import image_address
from skmodel.fields import TARGET_ACTION, row_bytes
from skmodel.geometry import MEMORY_ID_ACTION, even_bounds
from update_helpers import (
    FREE_PERIOD,
    SCRUB_TURN,
    NetworkMonitor,
    Pool,
    StreamWriter,
    check_every_latency,
    tree_hit_keys,
    wait_until,
)

from env.axi_agents import OKAY
from env.base_test import SkBaseTest, full_rate_faults
from env.clocking import cycle_now, wait_cycles
from env.control import Control

LIVE_SET = "acl-small-651"
ERROR_ROW = 2
BIT = 5
STREAM_ROWS = 160
BURST_ROWS = 8
FIND_LIMIT = 20_000
AFTER_WRITE_BACK = 1_000
TURN_WINDOW = SCRUB_TURN + 1


@pyuvm.test()
class ScrubTurn(SkBaseTest):
    """A corrected row of the action memory found by the scrubber while a long image
    stream goes to that memory at full load: the write-back takes its turn after 15
    image rows, and the stream keeps at least 15 rows in every 16 free cycles."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        live_bounds = even_bounds(geometry, 0, 1, 2)
        shadow_bounds = even_bounds(geometry, 0, 0, 2)
        await control.set_bounds(0, 0, live_bounds)
        await control.set_bounds(0, 1, shadow_bounds)
        live = rulegen.generate(LIVE_SET, id_space=self.parameters["RULES"])
        image = await control.load_tree(live, 0, 0, live_bounds)
        await control.arm(0, 0, image.descriptor)
        await control.commit_ok(0, 0b1)
        keys = tree_hit_keys(self.reference, rulegen.hit_keys(live, 800, self.seed), cycle_now())
        assert len(keys) > 200, f"only {len(keys)} keys win a tree rule"
        monitor = NetworkMonitor(self.dut, [MEMORY_ID_ACTION]).start()
        traffic = self.start_traffic(Pool(self.rng, keys).draw)

        # one flipped bit in a zero row of the shadow region
        first = shadow_bounds.range(TARGET_ACTION)[0]
        row = first + ERROR_ROW
        await control.write(regs.SCRUB_CONTROL, 0)
        await control.write(regs.INJECT_POS, BIT)
        await control.write(regs.INJECT, MEMORY_ID_ACTION | 1 << 31)
        resp = await self.env.image.write(image_address(TARGET_ACTION, 0, 1, row), row_bytes(0, 1))
        assert resp == OKAY, f"error row answered {resp}"
        assert not await control.read(regs.INJECT) >> 31, "injection still armed"

        # a stream to the other rows of the action memory, then the scrubber
        stream = StreamWriter(self.env)
        rows = list(range(row + 1, row + 1 + STREAM_ROWS))
        stream.refill = lambda: [
            (
                image_address(TARGET_ACTION, 0, 1, rows[index]),
                bytes(self.rng.getrandbits(8) for _ in range(16 * BURST_ROWS)),
            )
            for index in range(0, len(rows), BURST_ROWS)
        ]
        stream.start()
        await wait_cycles(self.dut, 200)
        stream_start = cycle_now()
        await control.write(regs.SCRUB_CONTROL, 1 | 1 << 16)
        await wait_until(
            self.dut,
            lambda: monitor.reports(MEMORY_ID_ACTION, "corrected"),
            FIND_LIMIT,
            "the scrubber found no error in the action memory",
        )
        found = monitor.reports(MEMORY_ID_ACTION, "corrected")[0]
        await wait_until(
            self.dut,
            lambda: monitor.reports(MEMORY_ID_ACTION, "freed", found),
            FIND_LIMIT,
            "the corrected row was never written back",
        )
        freed = monitor.reports(MEMORY_ID_ACTION, "freed", found)[0]
        await wait_cycles(self.dut, AFTER_WRITE_BACK)
        await control.write(regs.SCRUB_CONTROL, 0)
        stream_end = cycle_now()
        responses = await stream.stop()
        await traffic.stop()
        await monitor.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)
        assert all(resp == OKAY for _, resp in responses), "stream burst refused"

        # the write-back took its turn after at most 15 image rows
        scrub = monitor.scrubs(MEMORY_ID_ACTION, stream_start)
        assert any(command.row == row for command in scrub), f"row {row} never sent to the scrubber"
        between = monitor.reports(MEMORY_ID_ACTION, "landed", found - 1, freed - 1)
        after = monitor.reports(MEMORY_ID_ACTION, "landed", freed)
        print(
            f"write_back_rows_between={len(between)} write_back_cycles={freed - found}", flush=True
        )
        assert len(between) <= SCRUB_TURN, (
            f"{len(between)} image rows landed between the read that found the error "
            f"(report in cycle {found}) and its write-back (cycle {freed})"
        )
        assert freed - found <= TURN_WINDOW * FREE_PERIOD, (
            f"write-back {freed - found} cycles after the read"
        )
        assert after, "the stream ended before the write-back"

        # image rows took at least 15 of every 16 free cycles
        faults = full_rate_faults(self.env.keys.monitor.cycles, stream_start, stream_end)
        assert not faults, f"key load not full during the stream, first {faults[0]}"
        landed = monitor.reports(MEMORY_ID_ACTION, "landed", stream_start + 100, stream_end)
        window = TURN_WINDOW * FREE_PERIOD
        short = []
        for index, start in enumerate(landed):
            if start + window > landed[-1]:
                break
            count = sum(1 for cycle in landed[index : index + TURN_WINDOW + 1] if cycle < start + window)
            if count < SCRUB_TURN:
                short.append((start, count))
        rate = (len(landed) - 1) * FREE_PERIOD / (landed[-1] - landed[0])
        print(f"scrub_turn_image_rate={rate:.4f}", flush=True)
        assert not short, f"windows of 16 free cycles with fewer than 15 image rows: {short[:4]}"

        last = await control.read(regs.CORR_LAST)
        assert last >> 31 and (last >> 16 & 0x7F, last & 0xFFFF) == (MEMORY_ID_ACTION, row), (
            f"CORR_LAST {last:#x} does not name the error row {row}"
        )
        assert await control.counter(regs.COUNT_UNCORRECTABLE) == 0
        assert await control.read(regs.UE_LOG_STATUS) == 0, "UE_LOG holds entries"
