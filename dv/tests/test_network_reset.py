import pyuvm
from reset_helpers import reset_with_access
from skmodel import regs, rulegen
from skmodel.builder import build_tree
from skmodel.fields import TARGET_ACTION, TARGET_LEAF
from skmodel.geometry import MEMORY_ID_ACTION, MEMORY_ID_LEAF0, memory_id
from skmodel.refmodel import LATENCY
from update_helpers import (
    NetworkMonitor,
    Pool,
    StreamWriter,
    check_every_latency,
    interleaved_rows,
    single_row_writes,
    write_image,
)

from env import coverage
from env.base_test import SkBaseTest, switching_keys
from env.clocking import cycle_now, wait_cycles
from env.control import Control

LIVE_SET = "acl-small-681"
NEW_SET = "fw-small-682"
# the image port feeds one row at a time, so about two rows are in flight at once
IMAGES_IN_FLIGHT = 2
SCRUBS_IN_FLIGHT = 4
BUSY_LIMIT = 5_000
AFTER_COMMIT = 200


def memory_of(item, leaf_size):
    target, row = item
    if target == TARGET_ACTION:
        return MEMORY_ID_ACTION
    if target == TARGET_LEAF:
        return memory_id(0, MEMORY_ID_LEAF0 + row % leaf_size)
    return memory_id(0, target)


@pyuvm.test()
class NetworkReset(SkBaseTest):
    """Reset while commands are on the maintenance bus and image and scrub entries are
    full, then an access on every port in the first cycle after reset, and updates and
    lookups checked against the model again."""

    async def body(self):
        self.control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        self.live = rulegen.generate(LIVE_SET, id_space=rules)
        fresh = rulegen.generate(NEW_SET, id_space=rules)
        await self.install()
        await self.control.set_bounds(0, 1, self.bounds[1])
        keys = rulegen.hit_keys(self.live, 400, self.seed) + rulegen.hit_keys(fresh, 400, self.seed + 1)
        pool = Pool(self.rng, keys)
        traffic = self.start_traffic(pool.draw)
        memories = geometry.all_memory_ids()
        monitor = NetworkMonitor(self.dut, memories).start()

        # a stream over every memory with the scrubber at its shortest interval
        new_image = build_tree(
            fresh, geometry.leaf_size, geometry, self.bounds[1], region=1, pipeline=0
        )
        stream = StreamWriter(self.env, outstanding=8)
        stream.refill = lambda: single_row_writes(new_image, interleaved_rows(new_image))
        start = cycle_now()
        await self.control.write(regs.SCRUB_CONTROL, 1 | 1 << 16)
        stream.start()

        peaks = {"images": 0, "scrubs": 0}

        def busy():
            images = sum(
                len(monitor.images(memory, start)) - len(monitor.reports(memory, "landed", start))
                for memory in memories
            )
            scrubs = sum(
                len(monitor.scrubs(memory, start)) - len(monitor.reports(memory, "freed", start))
                for memory in memories
            )
            on_bus = str(self.dut.u_dut.mnt_cmd.value)[0] == "1"
            peaks["images"] = max(peaks["images"], images)
            peaks["scrubs"] = max(peaks["scrubs"], scrubs)
            return images >= IMAGES_IN_FLIGHT and scrubs >= SCRUBS_IN_FLIGHT and on_bus

        while not busy():
            assert cycle_now() - start < BUSY_LIMIT, f"the network never held enough commands, peaks {peaks}"
            await wait_cycles(self.dut, 1)
        stream.running = False
        stream.queue.clear()
        coverage.sample_reset_during("update")
        first = await reset_with_access(self)
        await stream.task

        # nothing from before the reset comes back after it
        after = [command.cycle for command in monitor.commands if command.cycle >= first]
        reports = [report for report in monitor.status if report.cycle >= first]
        assert not reports or (after and reports[0].cycle > after[0]), (
            f"status report in cycle {reports[0].cycle} before any command after the reset"
        )
        assert await self.control.read(regs.SCRUB_CONTROL) == 0

        # the block works again: a tree, a stream of the new one under keys, and a commit
        await traffic.stop()
        await self.install()
        traffic = self.start_traffic(pool.draw)
        await self.control.write(regs.SCRUB_CONTROL, 1 | 1 << 16)
        await self.control.set_bounds(0, 1, self.bounds[1])
        await write_image(self.env, new_image, outstanding=4)
        await self.control.arm(0, 0, new_image.descriptor)
        record = await self.control.commit_ok(0, 0b1)
        await wait_cycles(self.dut, AFTER_COMMIT)
        await self.control.write(regs.SCRUB_CONTROL, 0)
        await traffic.stop()
        await monitor.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)
        assert switching_keys(self.reference, self.env.scoreboard.accepted, record.b_cycle, LATENCY)
        written = {memory_of(item, geometry.leaf_size) for item in new_image.memory}
        seen = {command.memory for command in monitor.commands if not command.scrub and command.cycle >= first}
        assert written <= seen, f"no image row after the reset to memories {sorted(written - seen)}"

    async def install(self):
        self.bounds = [self.control.region_bounds(0, region, 2) for region in (0, 1)]
        await self.control.set_bounds(0, 0, self.bounds[0])
        image = await self.control.load_tree(self.live, 0, 0, self.bounds[0])
        await self.control.arm(0, 0, image.descriptor)
        await self.control.commit_ok(0, 0b1)
        return image
