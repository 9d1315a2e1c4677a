from collections import Counter

import cocotb
import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import image_address
from skmodel.fields import TARGET_CUT1, row_bytes
from skmodel.geometry import memory_id
from skmodel.refmodel import LATENCY
from update_helpers import NetworkMonitor, Pool, check_every_latency, region_state

from env.axi_agents import OKAY, SLVERR
from env.base_test import SkBaseTest, switching_keys
from env.clocking import wait_cycles
from env.control import Control

PROFILE = 0
LIVE_SET = "acl-small-641"
NEW_SET = "fw-small-642"
MEMORY = TARGET_CUT1
RANGE_ROWS = 100
BURST_ROWS = 4
# wanted image address handshake, counted from the bounds write's handshake
OFFSETS = (0, -2, -1, 0, 1, 2, 3, 0, -3, 0, 1, -1)
REQUIRED_AT_ZERO = 2
SETTLE = 200


@pyuvm.test()
class BoundsImageRace(SkBaseTest):
    """A REGION_BOUNDS write that moves a FREE region's range and an image burst into
    the old range, with handshakes in the same cycle and a few cycles apart. Either the
    bounds write is refused and the burst is written, or the bounds move and the burst
    is refused; no row ever reaches the bus outside the bounds its region holds."""

    async def body(self):
        control = Control(self.env)
        await self.wait_init()
        rules = self.parameters["RULES"]
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        await control.set_bounds(0, 0, bounds[0])
        live = rulegen.generate(LIVE_SET, id_space=rules)
        image = await control.load_tree(live, 0, 0, bounds[0])
        await control.arm(PROFILE, 0, image.descriptor)
        await control.commit_ok(PROFILE, 0b1)
        fresh = rulegen.generate(NEW_SET, id_space=rules)
        keys = rulegen.hit_keys(live, 400, f"{self.seed}/live") + rulegen.hit_keys(
            fresh, 400, f"{self.seed}/new"
        )
        pool = Pool(self.rng, keys)
        traffic = self.start_traffic(pool.draw)
        monitor = NetworkMonitor(self.dut, []).start()

        base = bounds[1].range(MEMORY)[0]
        old = (base, base + RANGE_ROWS - 1)
        new = (base + RANGE_ROWS, base + 2 * RANGE_ROWS - 1)
        row = base + RANGE_ROWS // 2
        address = image_address(MEMORY, 0, 1, row)
        memory = memory_id(0, MEMORY)
        selection = regs.REGION_SELECT_WORD(1, 0, MEMORY)
        delay = 0
        outcomes = Counter()
        offsets = []
        for index, target in enumerate(OFFSETS):
            await control.write(regs.REGION_SELECT, selection)
            await control.write(regs.REGION_BOUNDS, regs.REGION_BOUNDS_WORD(*old))
            data = b"".join(row_bytes(self.rng.getrandbits(46), 1) for _ in range(BURST_ROWS))
            count = len(self.env.image.bursts)
            word = regs.REGION_BOUNDS_WORD(*new)
            if delay >= 0:
                bounds_task = cocotb.start_soon(self.env.csr.write(regs.REGION_BOUNDS, word))
                await wait_cycles(self.dut, delay)
                image_task = cocotb.start_soon(self.env.image.write(address, data))
            else:
                image_task = cocotb.start_soon(self.env.image.write(address, data))
                await wait_cycles(self.dut, -delay)
                bounds_task = cocotb.start_soon(self.env.csr.write(regs.REGION_BOUNDS, word))
            record = await bounds_task
            resp = await image_task
            burst = self.env.image.bursts[count]
            offset = burst.aw_cycle - record.aw_cycle
            offsets.append(offset)
            outcome = (record.resp, resp)
            outcomes[outcome] += 1
            where = f"round {index}, burst handshake {offset:+d} from the bounds write"
            self.logger.info(f"{where}: bounds {record.resp}, burst {resp}")

            # the burst was checked against the bounds that hold when its rows land
            finished_before = burst.b_cycle <= record.aw_cycle
            if record.resp == OKAY:
                assert resp == SLVERR or finished_before, (
                    f"{where}: bounds moved and the burst into the old range was written"
                )
            else:
                assert record.resp == SLVERR, f"{where}: bounds write answered {record.resp}"
                assert resp == OKAY, f"{where}: bounds write refused and the burst refused too"
            if record.resp == OKAY:
                late = [
                    command
                    for command in monitor.images(memory, record.b_cycle)
                    if old[0] <= command.row <= old[1]
                ]
                assert not late, f"{where}: row {late[0].row} sent in cycle {late[0].cycle}"
            state, pending = await region_state(control, 0, 1, MEMORY)
            assert (state, pending) == (0, 0), f"{where}: state {state}, {pending} rows pending"
            held = await control.read(regs.REGION_BOUNDS)
            expected = new if record.resp == OKAY else old
            assert held == regs.REGION_BOUNDS_WORD(*expected), (
                f"{where}: REGION_BOUNDS reads {held:#010x}, expected range {expected}"
            )
            following = OFFSETS[index + 1] if index + 1 < len(OFFSETS) else target
            delay += following - offset
            await wait_cycles(self.dut, 20)

        # the region takes its full bounds and an image, written with no keys running,
        # and keys check it from before its commit
        await traffic.stop()
        await control.set_bounds(0, 1, bounds[1])
        shadow = await control.load_tree(fresh, 0, 1, bounds[1])
        traffic = self.start_traffic(pool.draw)
        await wait_cycles(self.dut, SETTLE)
        await control.arm(PROFILE, 0, shadow.descriptor)
        record = await control.commit_ok(PROFILE, 0b1)
        await wait_cycles(self.dut, SETTLE)
        await traffic.stop()
        await monitor.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)
        assert switching_keys(self.reference, self.env.scoreboard.accepted, record.b_cycle, LATENCY)
        self.logger.info(f"offsets {offsets}, outcomes {dict(outcomes)}")
        zero = offsets.count(0)
        assert zero >= REQUIRED_AT_ZERO, f"only {zero} rounds met in the same cycle: {offsets}"
