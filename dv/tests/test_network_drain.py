import cocotb
import pyuvm
from cocotb.triggers import RisingEdge
from deep_helpers import deep_tree, full_depth
from skmodel import regs, rulegen
from skmodel.builder import image_address
from skmodel.fields import TARGET_ACTION, TARGET_BEATS, TARGET_LEAF, row_bytes
from skmodel.geometry import MEMORY_ID_ACTION, MEMORY_ID_LEAF0, even_bounds
from skmodel.refmodel import LATENCY
from skmodel.walker import walk
from update_helpers import (
    NetworkMonitor,
    Pool,
    check_every_latency,
    interleaved_rows,
    memory_readers,
    open_counts,
    region_state,
    single_row_writes,
    tree_hit_keys,
    write_bursts,
)

from env.axi_agents import OKAY
from env.base_test import SkBaseTest, switching_keys
from env.clocking import cycle_now, wait_cycles
from env.control import Control

# regions of the live tree, of the new tree and of the rows the scrubber corrects
LIVE, NEW, ERRORS = 0, 1, 2
SLOTS = 3
ERROR_ROUNDS = 8
BIT = 5
STREAM_ROWS = 320
OUTSTANDING = 8
SETTLE = 100
DRAIN_CYCLES = 600
AFTER_COMMIT = 1_500
POLL = 500
IMAGES_AT_ONCE = 2


class BackPressure:
    def __init__(self, dut):
        self.dut = dut
        self.cycles = set()
        self.running = True

    async def run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            if dut.s_img_wvalid.value == 1 and dut.s_img_wready.value == 0:
                self.cycles.add(cycle_now())


def target_of(memory):
    if memory == MEMORY_ID_ACTION:
        return TARGET_ACTION
    local = memory % 16
    return TARGET_LEAF if local >= MEMORY_ID_LEAF0 else local


@pyuvm.test()
class NetworkDrain(SkBaseTest):
    """Image rows wait in the slots of several memories while the image port is held
    and the scrubber has a command outstanding for every memory, at full load with
    the scrub interval at its minimum. Then traffic stops, everything drains and
    nothing is lost.

    Every image entry full at once is reached only in the unit bench of the head and
    the slots. Here the image port feeds one row at a time, so about two rows are in
    flight. The scrubber's credits are all taken because the first rounds read rows
    with a single-bit error, whose write-back holds each scrub entry for a second
    free cycle."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        memories = geometry.all_memory_ids()
        await control.write(regs.SCRUB_CONTROL, 0)
        bounds = {region: even_bounds(geometry, 0, slot, SLOTS) for region, slot in ((ERRORS, 0), (LIVE, 1), (NEW, 2))}
        for region, item in bounds.items():
            await control.set_bounds(0, region, item)

        # deep trees, so that every key reads every node memory
        size = rulegen.deep_set_size(geometry.leaf_size)
        live_pairs, live = deep_tree("drain-live", False, geometry, bounds[LIVE], 0, LIVE, range(size))
        new_pairs, new_image = deep_tree("drain-new", True, geometry, bounds[NEW], 0, NEW, range(size, 2 * size))
        await control.write_image(live)
        await control.arm(0, 0, live.descriptor)
        await control.commit_ok(0, 0b1)
        keys = [
            key for key in tree_hit_keys(self.reference, rulegen.hit_keys(live_pairs, 1500, self.seed), cycle_now())
            if full_depth(walk(live, key, strict=False))
        ]
        assert len(keys) >= 20, f"only {len(keys)} keys walk every level of the live tree"
        nodes = {memory for memory in memories if target_of(memory) != TARGET_LEAF}
        assert nodes <= memory_readers(live, keys, geometry), "a node memory is not read by every key"
        new_keys = [
            key for key in rulegen.hit_keys(new_pairs, 600, self.seed + 1)
            if full_depth(walk(new_image, key, strict=False))
        ]
        assert new_keys, "no key walks every level of the new tree"

        # rows of the first scrub rounds with one flipped bit, in every memory
        monitor = NetworkMonitor(self.dut, memories).start()
        await control.write(regs.INJECT_POS, BIT)
        for memory in memories:
            target = target_of(memory)
            for row in range(ERROR_ROUNDS):
                slot = row * geometry.leaf_size + memory % 16 - MEMORY_ID_LEAF0 if target == TARGET_LEAF else row
                await control.write(regs.INJECT, memory | 1 << 31)
                address = image_address(target, 0, ERRORS, slot)
                resp = await self.env.image.write(address, row_bytes(0, TARGET_BEATS[target]))
                assert resp == OKAY, f"error row at {address:#012x} answered {resp}"
        injected = len(memories) * ERROR_ROUNDS
        assert len(monitor.inj_taken) == injected, f"{len(monitor.inj_taken)} of {injected} injections taken"

        # the new tree row by row over every memory, the scrubber at its shortest interval
        pool = Pool(self.rng, keys)
        traffic = self.start_traffic(pool.draw)
        pressure = BackPressure(self.dut)
        watcher = cocotb.start_soon(pressure.run())
        await wait_cycles(self.dut, SETTLE)
        items = interleaved_rows(new_image)
        writes = single_row_writes(new_image, (items * (STREAM_ROWS // len(items) + 1))[:STREAM_ROWS])
        stream_start = cycle_now()
        writer = cocotb.start_soon(write_bursts(self.env, writes, OUTSTANDING))
        await wait_cycles(self.dut, SETTLE)
        start = cycle_now()
        await control.write(regs.SCRUB_CONTROL, 1 | 1 << 16)
        responses = await writer
        await control.write(regs.SCRUB_CONTROL, 0)
        await traffic.stop()
        await wait_cycles(self.dut, DRAIN_CYCLES)
        stop = cycle_now()
        pressure.running = False
        await watcher
        bad = [resp for resp in responses if resp != OKAY]
        assert not bad, f"{len(bad)} of {len(writes)} single-row bursts refused"
        state, pending = await region_state(control, 0, NEW)
        assert (state, pending) == (0, 0), f"region {NEW} state {state}, {pending} rows pending"

        # every command found its entry and every entry emptied
        faults = []
        image_starts, image_ends, scrub_starts, scrub_ends = [], [], [], []
        for memory in memories:
            sent = [command.cycle for command in monitor.images(memory, stream_start, stop)]
            landed = monitor.reports(memory, "landed", stream_start, stop)
            scrubs = monitor.scrubs(memory, start, stop)
            handshakes = [
                cycle for cycle, item, _ in monitor.scrub_handshakes if item == memory and start <= cycle <= stop
            ]
            freed = monitor.reports(memory, "freed", start, stop)
            if len(sent) != len(landed):
                faults.append(f"memory {memory:#x}: {len(sent)} image rows sent, {len(landed)} landed")
            if not len(handshakes) == len(scrubs) == len(freed):
                faults.append(
                    f"memory {memory:#x}: {len(handshakes)} scrub handshakes, {len(scrubs)} scrub "
                    f"commands, {len(freed)} entries freed"
                )
            if not monitor.reports(memory, "corrected", start, stop):
                faults.append(f"memory {memory:#x}: no corrected scrub read")
            rows = [command.row for command in scrubs]
            depth = geometry.depth(target_of(memory))
            skipped = [(earlier, later) for earlier, later in zip(rows, rows[1:]) if later != (earlier + 1) % depth]
            if skipped:
                faults.append(f"memory {memory:#x}: scrub rows jump {skipped[:3]}")
            image_starts += sent
            image_ends += landed
            scrub_starts += handshakes
            scrub_ends += freed
        assert not faults, "; ".join(faults[:6])

        # one cycle with the port held, two rows in slots and every scrub credit taken
        images = open_counts(image_starts, image_ends, start, stop)
        scrubs = open_counts(scrub_starts, scrub_ends, start, stop)
        held = [cycle in pressure.cycles for cycle in range(start, stop + 1)]
        full = [
            start + index
            for index, (image, scrub, hold) in enumerate(zip(images, scrubs, held))
            if hold and image >= IMAGES_AT_ONCE and scrub == len(memories)
        ]
        credits_taken = [start + index for index, scrub in enumerate(scrubs) if scrub == len(memories)]
        print(
            f"image_rows_in_flight_peak={max(images)} scrub_commands_open_peak={max(scrubs)} "
            f"w_backpressure_cycles={len(pressure.cycles)} scrub_credits_taken_cycles={len(credits_taken)} "
            f"full_network_cycles={len(full)}",
            flush=True,
        )
        assert full, (
            f"no cycle with the W channel held, {IMAGES_AT_ONCE} image rows in flight and all "
            f"{len(memories)} scrub commands open (peaks {max(images)} and {max(scrubs)})"
        )

        # the new tree is whole for keys
        self.reference.image_written(new_image)
        await control.arm(0, 0, new_image.descriptor)
        record = await control.commit_ok(0, 0b1)
        pool.keys = keys + new_keys
        traffic = self.start_traffic(pool.draw)
        await wait_cycles(self.dut, AFTER_COMMIT)
        await traffic.stop()
        await monitor.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)
        assert switching_keys(self.reference, self.env.scoreboard.accepted, record.b_cycle, LATENCY)
        fresh = set(new_keys)
        new_results = [
            accept for accept in self.env.scoreboard.accepted
            if accept.cycle > record.b_cycle and accept.key in fresh
        ]
        assert new_results, "no key of the new tree checked after the commit"

        # scrub rounds go on to the end of a pass
        passes = await control.read(regs.SCRUB_PASSES)
        await control.write(regs.SCRUB_CONTROL, 1 | 1 << 16)
        resumed = cycle_now()
        limit = max(geometry.depth(target_of(memory)) for memory in memories) * (len(memories) + 4)
        while await control.read(regs.SCRUB_PASSES) == passes:
            assert cycle_now() - resumed < limit, f"SCRUB_PASSES still {passes} after {limit} cycles"
            await wait_cycles(self.dut, POLL)
        await control.write(regs.SCRUB_CONTROL, 0)
        assert await control.counter(regs.COUNT_UNCORRECTABLE) == 0
        assert await control.read(regs.UE_LOG_STATUS) == 0, "UE_LOG holds entries"
