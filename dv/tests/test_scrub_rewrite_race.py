from collections import Counter
from dataclasses import dataclass, field

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge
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
FIND_LIMIT = 20_000
AFTER_COMMIT = 2_500
# a rewrite that was not dropped would be granted well within this many cycles
REWRITE_WINDOW = 200
# cycles for a scrub round in progress to end after the enable clears
SCRUB_STOP = 64
TREE_MEMS = 16
ROW_BITS = 16


def request_fields(handle):
    """(valid, write, row) of a maintenance request; the data is left out."""
    text = str(handle.value)
    return text[0] == "1", text[1] == "1", int(text[2 : 2 + ROW_BITS].replace("X", "0"), 2)


def ready(handle):
    return str(handle.value)[0] == "1"


@dataclass
class PortWatch:
    """Grants on one row of one memory's maintenance port, split into the
    scrubber's and the image path's by the scrubber's own request and grant."""

    row: int
    events: list = field(default_factory=list)
    release_after_reads: int = 0
    release: object = None
    done: bool = False

    def kinds(self):
        return [kind for _, kind in self.events]

    def first(self, kind, after=-1):
        return next((cycle for cycle, name in self.events if name == kind and cycle > after), None)


async def watch_port(dut, ports, watch):
    port, port_rsp, scrub, scrub_rsp = ports
    while not watch.done:
        await FallingEdge(dut.clk)
        cycle = cycle_now()
        scrub_valid, scrub_write, scrub_row = request_fields(scrub)
        scrub_grant = scrub_valid and ready(scrub_rsp)
        valid, write, row = request_fields(port)
        if scrub_grant and scrub_row == watch.row:
            watch.events.append((cycle, "scrub_write" if scrub_write else "scrub_read"))
            reads = watch.kinds().count("scrub_read")
            if not scrub_write and watch.release and reads == watch.release_after_reads:
                watch.release()
        elif valid and write and row == watch.row and ready(port_rsp):
            watch.events.append((cycle, "image_write"))


class LastBeatHold:
    """Holds the last W beat of the next image burst until released; the
    earlier beats of the row go out as the port takes them."""

    def __init__(self, dut, master, beats):
        self.dut = dut
        self.channel = master.write_if.w_channel
        self.beats = beats
        self.released_cycle = None
        self.channel.pause = beats == 1

    async def hold(self):
        sent = 0
        while sent < self.beats - 1:
            await FallingEdge(self.dut.clk)
            if self.dut.s_img_wvalid.value == 1 and self.dut.s_img_wready.value == 1:
                sent += 1
        self.channel.pause = True

    def release(self):
        self.released_cycle = cycle_now()
        self.channel.pause = False


def hottest(counts, accept):
    candidates = [(count, item) for item, count in counts.items() if accept(item)]
    return max(candidates)[1] if candidates else None


@pyuvm.test()
class ScrubRewriteRace(SkBaseTest):
    """A row of a FREE region holds a single-bit error that the scrubber finds, and an
    image row lands on it between the rewrite's read and its write. The rewrite must
    be dropped and the image row must stay."""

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

        # a zero row with one flipped bit, then the image row, whose last beat is held
        # until the scrubber's rewrite has read the row, so it lands before the rewrite
        for memory, row, item, bit in races:
            target, image_row = item
            beats = TARGET_BEATS[target]
            address = image_address(target, 0, 1, image_row)
            await control.write(regs.SCRUB_CONTROL, 0)
            await wait_cycles(self.dut, SCRUB_STOP)
            watch = PortWatch(row)
            watcher = cocotb.start_soon(watch_port(self.dut, self.ports(memory), watch))
            await control.write(regs.INJECT_POS, bit)
            await control.write(regs.INJECT, memory | 1 << 31)
            resp = await self.env.image.write(address, row_bytes(0, beats))
            assert resp == OKAY, f"zero row at {address:#012x} answered {resp}"
            assert not await control.read(regs.INJECT) >> 31, "injection still armed"

            hold = LastBeatHold(self.dut, self.env.image.master, beats)
            watch.release = hold.release
            watch.release_after_reads = 2
            cocotb.start_soon(hold.hold())
            data = row_bytes(new_image.memory[item], beats)
            write = cocotb.start_soon(self.env.image.write(address, data))
            await control.write(regs.SCRUB_CONTROL, 1 | 1 << 16)
            start = cycle_now()
            while not write.done():
                assert cycle_now() - start < FIND_LIMIT, (
                    f"memory {memory:#x} row {row}: image row not released, port {watch.events}"
                )
                await wait_cycles(self.dut, 16)
            resp = write.result()
            assert resp == OKAY, f"image row at {address:#012x} answered {resp}"
            await wait_cycles(self.dut, REWRITE_WINDOW)
            watch.done = True
            await watcher
            self.check_race(memory, row, watch, hold)
            last = await control.read(regs.CORR_LAST)
            assert last >> 31 and (last >> 16 & 0x7F, last & 0xFFFF) == (memory, row), (
                f"CORR_LAST {last:#x} does not name memory {memory:#x} row {row}"
            )

        # commit and classify against the new rules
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

    def ports(self, memory):
        top = self.dut.u_dut
        if memory == MEMORY_ID_ACTION:
            return (top.action_mnt_req, top.action_mnt_rsp, top.scrub_action_req,
                    top.scrub_action_rsp)
        pipeline, local = divmod(memory, TREE_MEMS)
        return (top.tree_mnt_req[pipeline][local], top.tree_mnt_rsp[pipeline][local],
                top.scrub_req[pipeline][local], top.scrub_rsp[pipeline][local])

    def check_race(self, memory, row, watch, hold):
        """The zero row, the scrubber's read that finds its error and the rewrite's
        read, then the image row, and never the rewrite."""
        events = watch.events
        where = f"memory {memory:#x} row {row}, port {events}"
        assert watch.kinds()[:4] == ["image_write", "scrub_read", "scrub_read", "image_write"], (
            f"unexpected order on {where}"
        )
        rewrite_read = events[2][0]
        landed = events[3][0]
        assert hold.released_cycle == rewrite_read, (
            f"last beat released in cycle {hold.released_cycle}, rewrite read in {rewrite_read}"
        )
        assert "scrub_write" not in watch.kinds(), f"rewrite not dropped on {where}"
        self.logger.info(
            f"memory {memory:#x} row {row}: error found in cycle {events[1][0]}, rewrite read "
            f"in {rewrite_read}, image row landed in {landed}, no rewrite up to "
            f"{landed + REWRITE_WINDOW}"
        )
